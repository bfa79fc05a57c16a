// Expected instruction stream: the trace, with the boot and trap stubs the
// backend splices in, and the code writes that each FENCE.I publishes.
typedef enum int {
  ENTRY_TRACE,
  ENTRY_BOOT,
  ENTRY_STUB,
  ENTRY_TOP_FAULT  // the fall-through past the top of the address space
} wh_tb_entry_kind_e;

typedef enum int {
  SERIAL_NONE,
  SERIAL_ECALL,
  SERIAL_EBREAK,
  SERIAL_MRET,
  SERIAL_SRET,
  SERIAL_FENCE_I,
  SERIAL_SFENCE_VMA
} wh_tb_serial_e;

typedef struct {
  bit [63:0] pc;
  bit [63:0] image_pc;  // where the program image holds it
  bit [31:0] bits;
  int unsigned len;
  wh_priv_e priv;
  int unsigned asid;
  wh_tb_entry_kind_e kind;
  int trace_index;
} wh_tb_entry_t;

typedef struct {
  bit [63:0] pc;
  bit [15:0] parcel;
} wh_tb_code_write_t;

localparam bit [31:0] INSTR_ECALL = 32'h0000_0073;
localparam bit [31:0] INSTR_EBREAK = 32'h0010_0073;
localparam bit [31:0] INSTR_C_EBREAK = 32'h0000_9002;
localparam bit [31:0] INSTR_MRET = 32'h3020_0073;
localparam bit [31:0] INSTR_SRET = 32'h1020_0073;
localparam bit [31:0] INSTR_SFENCE_ALL = 32'h1200_0073;

function automatic wh_tb_serial_e wh_tb_serial_kind(bit [31:0] bits);
  if (bits[1:0] != 2'b11) return bits == INSTR_C_EBREAK ? SERIAL_EBREAK : SERIAL_NONE;
  if (bits == INSTR_ECALL) return SERIAL_ECALL;
  if (bits == INSTR_EBREAK) return SERIAL_EBREAK;
  if (bits == INSTR_MRET) return SERIAL_MRET;
  if (bits == INSTR_SRET) return SERIAL_SRET;
  if (bits[6:0] == 7'b000_1111 && bits[14:12] == 3'b001) return SERIAL_FENCE_I;
  if (bits[6:0] == 7'b111_0011 && bits[14:7] == 8'h00 && bits[31:25] == 7'b000_1001) begin
    return SERIAL_SFENCE_VMA;
  end
  return SERIAL_NONE;
endfunction

class wh_tb_stream;
  wh_tb_options options;
  wh_tb_memory memory;

  wh_tb_entry_t trace[$];
  wh_tb_entry_t initial_stream[$];
  wh_tb_code_write_t fence_writes[int][$];  // by trace index of the FENCE.I
  int unsigned image_mismatches;

  function new(wh_tb_options options, wh_tb_memory memory);
    this.options = options;
    this.memory  = memory;
  endfunction

  // Physical address of an image address.
  function bit [PA_W-1:0] program_pa(bit [63:0] image_pc);
    return PA_W'(image_pc + (options.translated() ? options.phys_offset() : options.va_offset));
  endfunction

  // Lines "I pc bits" are committed instructions. Lines "W address bits"
  // are code stores made visible by the FENCE.I on the line before them.
  function bit load_trace(string path);
    int fd;
    string kind;
    bit [63:0] pc;
    bit [63:0] bits;
    wh_tb_entry_t entry;
    int unsigned space = options.asid;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fscanf(
        fd, "%s %h %h", kind, pc, bits
    ) == 3) begin
      if (kind == "W") begin
        if (trace.size() == 0) return 0;
        fence_writes[trace.size()-1].push_back('{pc: pc, parcel: bits[15:0]});
        if (bits[1:0] == 2'b11)
          fence_writes[trace.size()-1].push_back('{pc: pc + 2, parcel: bits[31:16]});
        continue;
      end
      // code shared by both address spaces runs in the one in force
      if (options.in_alt_image(pc)) space = options.alt_asid;
      else if (options.in_alt_va(pc)) space = options.asid;
      entry.pc = options.fetch_va(pc);
      entry.image_pc = pc;
      entry.asid = space;
      entry.bits = bits[31:0];
      entry.len  = bits[1:0] == 2'b11 ? 4 : 2;
      if (entry.len == 2) entry.bits[31:16] = '0;
      entry.priv = options.priv;
      entry.kind = ENTRY_TRACE;
      entry.trace_index = trace.size();

      // Straight code that runs past the top of the address space ends the
      // program with a fault there.
      if (!options.fits(entry.pc)) begin
        entry.kind = ENTRY_TOP_FAULT;
        entry.trace_index = -1;
        trace.push_back(entry);
        break;
      end
      trace.push_back(entry);
    end
    $fclose(fd);
    return trace.size() != 0;
  endfunction

  // Instructions of the trace, without a closing fault.
  function int traced();
    return (trace.size() != 0 && trace[$].kind == ENTRY_TOP_FAULT) ? trace.size() - 1 : trace.size();
  endfunction

  // The image, with the stores of each FENCE.I applied when it commits, must
  // hold every traced instruction.
  function void check_image();
    bit [15:0] overlay[bit [63:0]];
    foreach (trace[i]) begin
      if (trace[i].kind != ENTRY_TRACE) continue;
      for (int unsigned half = 0; half < trace[i].len / 2; half++) begin
        bit [63:0] address = trace[i].image_pc + 2 * half;
        bit [15:0] want = trace[i].bits[16*half+:16];
        bit [15:0] have;
        have = overlay.exists(address) ? overlay[address] : memory.read_parcel(program_pa(address));
        if (have != want) begin
          image_mismatches++;
          if (image_mismatches <= 4) begin
            $error("stream: trace bits %h at %h differ from the image (%h)", want, address, have);
          end
        end
      end
      if (fence_writes.exists(i)) begin
        foreach (fence_writes[i][k]) overlay[fence_writes[i][k].pc] = fence_writes[i][k].parcel;
      end
    end
  endfunction

  function void publish_writes(int trace_index);
    if (!fence_writes.exists(trace_index)) return;
    foreach (fence_writes[trace_index][i]) begin
      memory.write_parcel(program_pa(fence_writes[trace_index][i].pc),
                          fence_writes[trace_index][i].parcel);
    end
  endfunction

  function wh_tb_entry_t stub_entry(bit [63:0] pc, bit [31:0] bits, wh_tb_entry_kind_e kind);
    wh_tb_entry_t entry;
    entry.pc = pc;
    entry.image_pc = pc;
    entry.bits = bits;
    entry.len = 4;
    entry.priv = PRIV_M;
    entry.asid = options.asid;
    entry.kind = kind;
    entry.trace_index = -1;
    return entry;
  endfunction

  function void build_initial();
    initial_stream = trace;
    if (options.needs_boot_stub()) begin
      initial_stream.push_front(stub_entry(options.boot_stub_pc, INSTR_MRET, ENTRY_BOOT));
    end
  endfunction

  function void write_stubs();
    memory.write_parcel(PA_W'(options.boot_stub_pc), INSTR_MRET[15:0]);
    memory.write_parcel(PA_W'(options.boot_stub_pc + 2), INSTR_MRET[31:16]);
    memory.write_parcel(PA_W'(options.trap_stub_pc), INSTR_SFENCE_ALL[15:0]);
    memory.write_parcel(PA_W'(options.trap_stub_pc + 2), INSTR_SFENCE_ALL[31:16]);
    memory.write_parcel(PA_W'(options.trap_stub_pc + 4), INSTR_MRET[15:0]);
    memory.write_parcel(PA_W'(options.trap_stub_pc + 6), INSTR_MRET[31:16]);
  endfunction
endclass

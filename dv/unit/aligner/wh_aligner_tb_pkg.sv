// Code memory, block former and reference model of the aligner testbench.
package wh_aligner_tb_pkg;
  import wh_pkg::*;

  localparam longint PAGE = 4096;
  localparam longint LINE = 64;
  localparam longint VA_MASK = (64'd1 << VA_W) - 1;

  typedef enum int {
    MIX_RANDOM,
    MIX_ALU32,
    MIX_ADDIW
  } mix_e;

  typedef enum int {
    POLICY_RANDOM,
    POLICY_FALL,
    POLICY_PAIRS    // a block ending on a first parcel, then a 2-byte block
  } policy_e;

  // ---------------------------------------------------------------------------
  // RANDOM NUMBERS
  // ---------------------------------------------------------------------------
  // A private generator keeps both simulators on the same stream.
  class tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 1;
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int below(int n);
      if (n <= 0) return 0;
      return int'(next() % 64'(n));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // INSTRUCTION ENCODING
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] enc_branch(int offset, bit [2:0] funct3, bit [4:0] rs1,
                                           bit [4:0] rs2);
    bit [12:0] o;
    o = 13'(offset);
    return {o[12], o[10:5], rs2, rs1, funct3, o[4:1], o[11], 7'b1100011};
  endfunction

  function automatic bit [31:0] enc_jal(int offset, bit [4:0] rd);
    bit [20:0] o;
    o = 21'(offset);
    return {o[20], o[10:1], o[11], o[19:12], rd, 7'b1101111};
  endfunction

  function automatic bit [31:0] enc_jalr(bit [4:0] rd, bit [4:0] rs1, int imm);
    bit [11:0] i;
    i = 12'(imm);
    return {i, rs1, 3'b000, rd, 7'b1100111};
  endfunction

  function automatic bit [15:0] enc_cj(int offset);
    bit [11:0] o;
    o = 12'(offset);
    return {3'b101, o[11], o[4], o[9:8], o[10], o[6], o[7], o[3:1], o[5], 2'b01};
  endfunction

  function automatic bit [15:0] enc_cb(int offset, bit bnez, bit [2:0] rs1c);
    bit [8:0] o;
    o = 9'(offset);
    return {2'b11, bnez, o[8], o[4:3], rs1c, o[7:6], o[2:1], o[5], 2'b01};
  endfunction

  function automatic bit [15:0] enc_cjr(bit link, bit [4:0] rs1);
    return {3'b100, link, rs1, 5'b00000, 2'b10};
  endfunction

  function automatic bit [15:0] enc_caddiw(bit [4:0] rd, int imm);
    bit [5:0] i;
    i = 6'(imm);
    return {3'b001, i[5], rd, i[4:0], 2'b01};
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE DECODE
  // ---------------------------------------------------------------------------
  function automatic bit is_link(bit [4:0] r);
    return r inside {5'd1, 5'd5};
  endfunction

  function automatic wh_cfi_e indirect_kind(bit [4:0] rd, bit [4:0] rs1);
    if (is_link(rd)) return (is_link(rs1) && rd != rs1) ? CFI_CORET : CFI_ICALL;
    return is_link(rs1) ? CFI_RET : CFI_IND;
  endfunction

  // Kind and byte offset of a transfer, from the whole instruction word.
  function automatic void ref_decode(bit [31:0] w, output wh_cfi_e kind, output longint offset);
    kind   = CFI_NONE;
    offset = 0;
    if (w[1:0] == 2'b11) begin
      if (w[6:0] == 7'h63 && !(w[14:12] inside {3'd2, 3'd3})) begin
        kind   = CFI_BRANCH;
        offset = longint'($signed({w[31], w[7], w[30:25], w[11:8], 1'b0}));
      end else if (w[6:0] == 7'h6f) begin
        kind   = is_link(w[11:7]) ? CFI_CALL : CFI_JUMP;
        offset = longint'($signed({w[31], w[19:12], w[20], w[30:21], 1'b0}));
      end else if (w[6:0] == 7'h67 && w[14:12] == 3'd0) begin
        kind = indirect_kind(w[11:7], w[19:15]);
      end
    end else begin
      case ({
        w[15:13], w[1:0]
      })
        5'b101_01: begin
          kind = CFI_JUMP;
          offset = longint'($signed({w[12], w[8], w[10:9], w[6], w[7], w[2], w[11], w[5:3], 1'b0}));
        end
        5'b110_01, 5'b111_01: begin
          kind   = CFI_BRANCH;
          offset = longint'($signed({w[12], w[6:5], w[2], w[11:10], w[4:3], 1'b0}));
        end
        5'b100_10: begin
          if (w[6:2] == 0 && w[11:7] != 0) begin
            kind = w[12] ? indirect_kind(5'd1, w[11:7]) : indirect_kind(5'd0, w[11:7]);
          end
        end
        default: ;
      endcase
    end
  endfunction

  function automatic bit is_direct(wh_cfi_e k);
    return k inside {CFI_BRANCH, CFI_JUMP, CFI_CALL};
  endfunction

  function automatic logic [XLEN-1:0] ext_tval(logic xlate_on, longint addr);
    logic [VA_W-1:0] a;
    a = VA_W'(addr);
    if (xlate_on) return {{(XLEN - VA_W) {a[VA_W-1]}}, a};
    return {{(XLEN - VA_W) {1'b0}}, a};
  endfunction

  // ---------------------------------------------------------------------------
  // CODE MEMORY
  // ---------------------------------------------------------------------------
  // Parcels appear on first read, drawn as whole instructions so that the
  // code has a realistic mix whatever the decode start.
  class tb_mem;
    bit [15:0] parcel[longint];
    bit page_fault[longint];
    bit line_error[longint];
    tb_rng rng;
    mix_e mix;
    int fault_percent;
    int error_percent;

    function new(tb_rng r);
      rng = r;
      mix = MIX_RANDOM;
      fault_percent = 0;
      error_percent = 0;
    endfunction

    function void put16(longint addr, bit [15:0] v);
      parcel[(addr&VA_MASK)>>1] = v;
    endfunction

    function void put32(longint addr, bit [31:0] v);
      put16(addr, v[15:0]);
      put16(addr + 2, v[31:16]);
    endfunction

    function bit [15:0] plain16();
      bit [15:0] v;
      wh_cfi_e k;
      longint o;
      do begin
        v = 16'(rng.next());
        if (v[1:0] == 2'b11) v[1:0] = 2'(rng.below(3));
        ref_decode({16'h0, v}, k, o);
      end while (k != CFI_NONE);
      return v;
    endfunction

    function bit [31:0] plain32();
      bit [ 6:0] ops[7] = '{7'h13, 7'h33, 7'h03, 7'h23, 7'h37, 7'h17, 7'h1b};
      bit [31:0] v;
      v = 32'(rng.next());
      v[6:0] = ops[rng.below(7)];
      return v;
    endfunction

    function bit [4:0] pick_reg();
      int r;
      r = rng.below(6);
      if (r == 0) return 5'd0;
      if (r == 1) return 5'd1;
      if (r == 2) return 5'd5;
      return 5'(rng.below(32));
    endfunction

    function void fill(longint addr);
      int r;
      bit room32;
      room32 = !parcel.exists(((addr + 2) & VA_MASK) >> 1);
      if (mix == MIX_ALU32 && room32) begin
        put32(addr, {12'(rng.below(4096)), 5'(rng.below(32)), 3'b000, 5'(rng.below(32)), 7'h13});
        return;
      end
      if (mix == MIX_ADDIW) begin
        put16(addr, enc_caddiw(5'(1 + rng.below(31)), rng.below(64)));
        return;
      end
      r = rng.below(100);
      if (!room32 && r >= 40 && r < 84) r = 0;
      if (r < 30) put16(addr, plain16());
      else if (r < 40) put16(addr, enc_caddiw(5'(1 + rng.below(31)), rng.below(64)));
      else if (r < 65) put32(addr, plain32());
      else if (r < 75) begin
        bit [2:0] f3[6] = '{3'd0, 3'd1, 3'd4, 3'd5, 3'd6, 3'd7};
        put32(addr, enc_branch(
              2 * (rng.below(256) - 128), f3[rng.below(6)], 5'(rng.below(32)), 5'(rng.below(32))));
      end else if (r < 80) put32(addr, enc_jal(2 * (rng.below(512) - 256), pick_reg()));
      else if (r < 84) put32(addr, enc_jalr(pick_reg(), pick_reg(), rng.below(4096)));
      else if (r < 88) put16(addr, enc_cj(2 * (rng.below(256) - 128)));
      else if (r < 93)
        put16(addr, enc_cb(2 * (rng.below(128) - 64), rng.chance(50), 3'(rng.below(8))));
      else if (r < 97) begin
        bit [4:0] rs1;
        rs1 = pick_reg();
        if (rs1 == 0) rs1 = 5'd7;
        put16(addr, enc_cjr(rng.chance(50), rs1));
      end else put16(addr, 16'(rng.next()));
    endfunction

    function bit [15:0] rd(longint addr);
      longint key;
      key = (addr & VA_MASK) >> 1;
      if (!parcel.exists(key)) fill(addr & VA_MASK);
      return parcel[key];
    endfunction

    function bit page_bad(longint addr);
      longint key;
      key = (addr & VA_MASK) / PAGE;
      if (!page_fault.exists(key)) page_fault[key] = rng.chance(fault_percent);
      return page_fault[key];
    endfunction

    function bit line_bad(longint addr);
      longint key;
      key = (addr & VA_MASK) / LINE;
      if (!line_error.exists(key)) line_error[key] = rng.chance(error_percent);
      return line_error[key];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // BLOCKS
  // ---------------------------------------------------------------------------
  typedef struct {
    int seq;
    longint start;
    int len;
    bit taken;
    int cfi_off;
    wh_cfi_e kind;
    longint target;
    bit hi_fault;
    wh_exc_e hi_cause;
  } tb_block_t;

  typedef struct {
    bit valid;
    int off;
    wh_exc_e cause;
  } tb_fault_t;

  function automatic wh_ftq_ptr_t ptr_of(int seq, int entries);
    return {1'((seq / entries) % 2), FTQ_IDX_W'(seq % entries)};
  endfunction

  // Fetch faults of a block as the I-cache reports them
  function automatic tb_fault_t block_fault(tb_mem mem, tb_block_t b);
    tb_fault_t f;
    longint last;
    f = '{valid: 0, off: 0, cause: EXC_NONE};
    last = b.start + b.len - 1;
    if (b.hi_fault) f = '{valid: 1, off: 0, cause: b.hi_cause};
    else if (mem.page_bad(b.start)) f = '{valid: 1, off: 0, cause: EXC_INSTR_PAGE};
    else if (mem.line_bad(b.start)) f = '{valid: 1, off: 0, cause: EXC_INSTR_ACCESS};
    else if ((last / LINE != b.start / LINE) && mem.line_bad(last)) begin
      f = '{valid: 1, off: int'((b.start / LINE + 1) * LINE - b.start), cause: EXC_INSTR_ACCESS};
    end
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // BLOCK FORMER
  // ---------------------------------------------------------------------------
  // Stands for the predictor: blocks end at the window or page end, or after
  // a transfer predicted taken, with predictions that are often wrong.
  class tb_former;
    tb_mem mem;
    tb_rng rng;
    policy_e policy;
    int window;
    longint pc;
    int guess_start;  // where the former believes the first instruction is
    int wrong_percent;
    tb_block_t fixed[longint];  // blocks with a set shape, by start address
    bit hi_fault_next;
    wh_exc_e hi_cause;

    function new(tb_mem m, tb_rng r, int window_bytes);
      mem = m;
      rng = r;
      window = window_bytes;
      policy = POLICY_RANDOM;
      wrong_percent = 30;
      guess_start = 0;
      hi_fault_next = 0;
    endfunction

    function void restart(longint new_pc);
      pc = new_pc & VA_MASK;
      guess_start = 0;
    endfunction

    function longint near(longint base);
      return (base + 2 * (rng.below(512) - 256)) & VA_MASK;
    endfunction

    function tb_block_t make(int seq);
      tb_block_t b;
      int page_left;
      int len;
      int off;
      bit picked;
      page_left = int'(PAGE - (pc % PAGE));
      len = (window < page_left) ? window : page_left;
      b = '{
          seq: seq,
          start: pc,
          len: len,
          taken: 0,
          cfi_off: 0,
          kind: CFI_NONE,
          target: 0,
          hi_fault: 0,
          hi_cause: EXC_NONE
      };
      if (fixed.exists(pc)) begin
        b = fixed[pc];
        b.seq = seq;
      end else if (policy == POLICY_PAIRS) begin
        b.len = (pc % 4 == 2) ? window - 2 : 2;
        if (b.len > page_left) b.len = page_left;
      end else if (policy == POLICY_RANDOM) begin
        if (rng.chance(10)) b.len = 2 * (1 + rng.below(len / 2));
        // walk the instructions the former believes in
        off = guess_start;
        picked = 0;
        while (!picked && off < b.len) begin
          bit [31:0] w;
          wh_cfi_e k;
          longint o;
          int ilen;
          w = {mem.rd(pc + off + 2), mem.rd(pc + off)};
          ilen = (w[1:0] == 2'b11) ? 4 : 2;
          ref_decode((ilen == 4) ? w : {16'h0, w[15:0]}, k, o);
          if (k != CFI_NONE && off + ilen <= page_left && rng.chance(70)) begin
            picked = 1;
            if (k != CFI_BRANCH || rng.chance(60)) begin
              b.taken = 1;
              b.cfi_off = off;
              b.kind = k;
              b.len = off + ilen;
              b.target = is_direct(k) ? ((pc + off + o) & VA_MASK) : near(pc);
              if (rng.chance(wrong_percent / 3)) b.target = near(b.target);
              if (rng.chance(wrong_percent / 3)) b.kind = wh_cfi_e'(1 + rng.below(7));
              if (rng.chance(wrong_percent / 4) && ilen == 4) b.len = off + 2;
            end
          end
          off += ilen;
        end
        if (!b.taken && rng.chance(wrong_percent / 3)) begin
          // a slot on whatever sits there
          b.cfi_off = 2 * rng.below(b.len / 2);
          b.taken = 1;
          b.kind = wh_cfi_e'(1 + rng.below(7));
          b.target = near(pc);
          if (b.cfi_off + 4 <= page_left && b.cfi_off + 4 <= window + 2 && rng.chance(50)) begin
            b.len = b.cfi_off + 4;
          end else begin
            b.len = b.cfi_off + 2;
          end
        end
      end
      // guess whether the next block starts inside an instruction
      guess_start = 0;
      if (!b.taken) begin
        off = 0;
        while (off < b.len) off += (mem.rd(pc + off) & 16'h3) == 16'h3 ? 4 : 2;
        guess_start = off - b.len;
      end
      if (hi_fault_next) begin
        b.hi_fault = 1;
        b.hi_cause = hi_cause;
        hi_fault_next = 0;
      end
      pc = b.taken ? b.target : ((pc + b.len) & VA_MASK);
      return b;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    int seq;
    wh_inst_t inst;
  } tb_exp_t;

  typedef struct {
    int seq;
    wh_pd_redirect_t rd;
  } tb_exp_rd_t;

  typedef struct {
    int seq;
    wh_pd_info_t pd;
  } tb_exp_pd_t;

  typedef struct {
    int off;
    int len;
    bit [31:0] bits;
    wh_cfi_e kind;
    longint offset;
    bit exc;
    bit second;
  } tb_item_t;

  // Expected instruction stream, redirects and summaries, from the rules of
  // the aligner applied to whole instructions.
  class tb_ref;
    tb_mem mem;
    int entries;
    logic [XLEN-1:0] hi_tval;
    logic xlate_on;

    tb_exp_t exp_inst[$];
    tb_exp_rd_t exp_rd[$];
    tb_exp_pd_t exp_pd[$];
    bit lenient_pd[int];

    // waiting first parcel
    bit tail_valid;
    int tail_seq;
    int tail_off;
    longint tail_pc;
    bit [15:0] tail_first;

    bit skip_valid;
    bit skip_carried;  // the skip is the second parcel of the block before
    int skip_seq;
    int skip_off;
    bit wrong_path;

    int redirects;
    int skip_slot_redirects;

    function new(tb_mem m, int ftq_entries);
      mem = m;
      entries = ftq_entries;
      reset();
      redirects = 0;
      skip_slot_redirects = 0;
    endfunction

    function void reset();
      exp_inst.delete();
      exp_rd.delete();
      exp_pd.delete();
      lenient_pd.delete();
      tail_valid = 0;
      skip_valid = 0;
      wrong_path = 0;
    endfunction

    function wh_inst_t make_inst(tb_block_t b, int off, int len, bit [31:0] bits);
      wh_inst_t i;
      i = '0;
      i.pc = VA_W'(b.start + off);
      i.ptr = ptr_of(b.seq, entries);
      i.off = BLOCK_OFF_W'(off);
      i.bits = (len == 2) ? {16'h0, bits[15:0]} : bits;
      i.rvc = len == 2;
      i.pred_npc = VA_W'(b.start + off + len);
      return i;
    endfunction

    function void add_redirect(tb_block_t b, int off, int len, longint target, bit taken,
                               wh_cfi_e kind);
      tb_exp_rd_t r;
      r.seq = b.seq;
      r.rd = '0;
      r.rd.ptr = ptr_of(b.seq, entries);
      r.rd.off = BLOCK_OFF_W'(off);
      r.rd.len = 4'(len);
      r.rd.inst_pc = VA_W'(b.start + off);
      r.rd.target = VA_W'(target);
      r.rd.taken = taken;
      r.rd.cfi = kind;
      exp_rd.push_back(r);
      wrong_path = 1;
      redirects++;
    endfunction

    // One accepted packet
    function void process(tb_block_t b, tb_fault_t f);
      int s;
      tb_item_t items[$];
      bit dangling;
      int dangle_off;
      bit has_exc;
      int rd_idx;
      bit rd_taken;
      longint rd_target;
      int rd_len;
      wh_cfi_e rd_kind;
      bit rd_split;
      int slot_idx;
      tb_exp_pd_t epd;
      int ncfi;
      bit split_skip;

      if (wrong_path) begin
        lenient_pd[b.seq] = 1;
        return;
      end

      s = 0;
      split_skip = 0;
      if (skip_valid) begin
        if (skip_seq == b.seq) begin
          s = skip_off;
          split_skip = skip_carried;
          // only a block that falls through passes the rest on
          if (skip_off > b.len && !b.taken) begin
            skip_seq = b.seq + 1;
            skip_off = skip_off - b.len;
            skip_carried = 1;
          end else begin
            skip_valid = 0;
          end
        end
      end

      // complete the waiting first parcel
      if (tail_valid) begin
        tb_exp_t e;
        bit [31:0] w;
        wh_cfi_e k;
        longint o;
        bit tail_rd;
        bit tail_taken;
        longint tail_target;
        w = {mem.rd(b.start), tail_first};
        e.seq = tail_seq;
        e.inst = '0;
        e.inst.pc = VA_W'(tail_pc);
        e.inst.ptr = ptr_of(tail_seq, entries);
        e.inst.off = BLOCK_OFF_W'(tail_off);
        e.inst.spill = 1;
        e.inst.page_cross = (b.start % PAGE) == 0;
        e.inst.last_in_block = 1;
        e.inst.pred_npc = VA_W'(tail_pc + 4);
        tail_valid = 0;
        if (s < 2) s = 2;
        if (f.valid && f.off == 0) begin
          e.inst.exc_valid = 1;
          e.inst.exc_cause = f.cause;
          e.inst.tval = b.hi_fault ? hi_tval : ext_tval(xlate_on, tail_pc + 2);
          exp_inst.push_back(e);
        end else begin
          e.inst.bits = w;
          ref_decode(w, k, o);
          // a slot at offset 0 lies inside the completed instruction
          tail_rd = 0;
          if (k inside {CFI_JUMP, CFI_CALL}) begin
            tail_rd = 1;
            tail_taken = 1;
            tail_target = tail_pc + o;
          end else if (b.taken && b.cfi_off == 0) begin
            tail_rd = 1;
            tail_taken = k != CFI_NONE && !is_direct(k);
            tail_target = tail_taken ? b.target : tail_pc + 4;
          end
          if (tail_rd) begin
            e.inst.pred_taken = tail_taken;
            if (tail_taken) e.inst.pred_npc = VA_W'(tail_target);
            exp_inst.push_back(e);
            add_redirect(b, 0, 4, tail_target, tail_taken, k);
            exp_rd[$].seq = tail_seq;
            exp_rd[$].rd.ptr = ptr_of(tail_seq, entries);
            exp_rd[$].rd.off = BLOCK_OFF_W'(tail_off);
            exp_rd[$].rd.inst_pc = VA_W'(tail_pc);
          end else begin
            exp_inst.push_back(e);
          end
        end
      end

      // instructions of this block from the first owed byte
      dangling = 0;
      dangle_off = 0;
      has_exc = 0;
      for (int off = s; off < b.len && !(b.taken && off > b.cfi_off);) begin
        tb_item_t it;
        bit [15:0] lo;
        lo = mem.rd(b.start + off);
        it = '{
            off: off,
            len: (lo[1:0] == 2'b11) ? 4 : 2,
            bits: 0,
            kind: CFI_NONE,
            offset: 0,
            exc: 0,
            second: 0
        };
        if (f.valid && off >= f.off) begin
          it.exc = 1;
          it.len = 2;
        end else if (it.len == 4 && off + 2 >= b.len) begin
          dangling   = 1;
          dangle_off = off;
          break;
        end else if (it.len == 4 && f.valid && off + 2 >= f.off) begin
          it.exc = 1;
          it.second = 1;
        end else begin
          it.bits = (it.len == 4) ? {mem.rd(b.start + off + 2), lo} : {16'h0, lo};
          ref_decode(it.bits, it.kind, it.offset);
        end
        items.push_back(it);
        if (it.exc) begin
          has_exc = 1;
          break;
        end
        off += it.len;
      end

      // predecode summary
      epd.seq = b.seq;
      epd.pd = '0;
      ncfi = 0;
      foreach (items[n]) begin
        if (items[n].exc) continue;
        if (items[n].kind == CFI_BRANCH) epd.pd.br_mask[items[n].off/2] = 1;
        if (items[n].kind != CFI_NONE && ncfi < 2) begin
          epd.pd.cfi_valid[ncfi] = 1;
          epd.pd.cfi_off[ncfi]   = BLOCK_OFF_W'(items[n].off);
          epd.pd.cfi_kind[ncfi]  = items[n].kind;
          epd.pd.cfi_len[ncfi]   = 4'(items[n].len);
          if (is_direct(items[n].kind)) begin
            epd.pd.cfi_target[ncfi] = VA_W'(b.start + items[n].off + items[n].offset);
          end
          ncfi++;
        end
      end
      exp_pd.push_back(epd);

      // a redirect from the completed parcel leaves this block on the wrong path
      if (wrong_path) return;

      // A slot on the skipped second parcel of the block before is stale and
      // falls through to the first owed instruction.
      if (split_skip && b.taken && b.cfi_off == 0) begin
        add_redirect(b, 0, 2, b.start + 2, 0, CFI_NONE);
        skip_slot_redirects++;
        return;
      end

      // early redirect
      rd_idx = -1;
      rd_split = 0;
      rd_taken = 0;
      rd_target = 0;
      rd_len = 2;
      rd_kind = CFI_NONE;
      slot_idx = -1;
      foreach (items[n]) begin
        if (rd_idx < 0 && !items[n].exc && items[n].kind inside {CFI_JUMP, CFI_CALL}
            && (!b.taken || items[n].off < b.cfi_off)) begin
          rd_idx = n;
          rd_taken = 1;
          rd_target = b.start + items[n].off + items[n].offset;
          rd_len = items[n].len;
          rd_kind = items[n].kind;
        end
      end
      if (rd_idx < 0 && b.taken && !has_exc) begin
        if (dangling && dangle_off == b.cfi_off) begin
          rd_split = 1;
        end else if (items.size() > 0) begin
          tb_item_t q;
          q = items[$];
          if (q.off == b.cfi_off) begin
            if (q.kind == b.kind && q.kind != CFI_NONE) begin
              slot_idx = items.size() - 1;
              if (is_direct(q.kind) && ((b.start + q.off + q.offset) & VA_MASK) != b.target) begin
                rd_idx = slot_idx;
                rd_taken = 1;
                rd_target = b.start + q.off + q.offset;
              end
            end else begin
              rd_idx = items.size() - 1;
              rd_taken = q.kind != CFI_NONE;
              rd_target = (q.kind == CFI_NONE) ? b.start + q.off + q.len :
                  is_direct(q.kind) ? b.start + q.off + q.offset : b.target;
            end
          end else if (q.len == 4 && q.off + 2 == b.cfi_off) begin
            rd_idx = items.size() - 1;
            rd_taken = q.kind != CFI_NONE && !is_direct(q.kind);
            rd_target = rd_taken ? b.target : b.start + q.off + 4;
          end
          if (rd_idx >= 0) begin
            rd_len  = q.len;
            rd_kind = q.kind;
          end
        end
      end

      // expected instructions
      foreach (items[n]) begin
        tb_exp_t e;
        if (rd_idx >= 0 && n > rd_idx) break;
        e.seq = b.seq;
        e.inst = make_inst(b, items[n].off, items[n].exc ? (items[n].second ? 4 : 2) : items[n].len,
                           items[n].bits);
        if (items[n].exc) begin
          e.inst.bits = 0;
          e.inst.exc_valid = 1;
          e.inst.exc_cause = f.cause;
          e.inst.tval = b.hi_fault ? hi_tval :
              ext_tval(xlate_on, b.start + items[n].off + (items[n].second ? 2 : 0));
        end
        e.inst.last_in_block = (n == rd_idx) || (n == items.size() - 1 && !dangling);
        if (n == rd_idx) begin
          e.inst.pred_taken = rd_taken;
          if (rd_taken) e.inst.pred_npc = VA_W'(rd_target);
        end else if (n == slot_idx) begin
          e.inst.pred_taken = 1;
          e.inst.pred_npc   = VA_W'(b.target);
        end
        exp_inst.push_back(e);
      end
      if (rd_idx >= 0) begin
        add_redirect(b, items[rd_idx].off, rd_len, rd_target, rd_taken, rd_kind);
      end else if (rd_split) begin
        add_redirect(b, dangle_off, 2, b.start + b.len, 0, CFI_NONE);
      end
      if (dangling && (rd_idx < 0)) begin
        tail_valid = 1;
        tail_seq = b.seq;
        tail_off = dangle_off;
        tail_pc = b.start + dangle_off;
        tail_first = mem.rd(b.start + dangle_off);
      end
    endfunction

    // Partial flush from block seq on
    function void drop_from(int seq);
      while (exp_inst.size() > 0 && exp_inst[$].seq >= seq) void'(exp_inst.pop_back());
      while (exp_rd.size() > 0 && exp_rd[$].seq >= seq) void'(exp_rd.pop_back());
      while (exp_pd.size() > 0 && exp_pd[$].seq >= seq) void'(exp_pd.pop_back());
      if (tail_valid && tail_seq >= seq) tail_valid = 0;
    endfunction
  endclass

endpackage

// Builds micro-op cache lines from the micro-ops the I-cache path writes into the queue.
module wh_uop_cache_build
  import wh_pkg::*;
  import wh_uop_cache_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE,
    parameter int unsigned IN_W = CFG.decode_w,
    parameter type uop_t = wh_uop_t,
    parameter int unsigned INFO_N = 16,  // blocks between the I-cache lookup and the queue write
    parameter int unsigned DROP_HIST = 8,  // I-cache line drops remembered for blocks in flight
    localparam int unsigned SETS = CFG.uc_sets,
    localparam int unsigned SLOTS = CFG.uc_line_uops,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = PA_W - LINE_OFF_W - SET_W + LINE_OFF_W - 1,
    localparam int unsigned DATA_W = $bits(uc_head_t) + SLOTS * $bits(uc_slot_t)
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    /* verilator lint_off UNUSEDSIGNAL */  // the flush offset does not matter here
    input wh_flush_t flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic fence_i,
    input wh_ic_inval_t [1:0] ic_inval,

    // Translation of each block looked up on the I-cache path
    input logic info_valid,
    input wh_ftq_ptr_t info_ptr,
    input logic [PPN_W-1:0] info_ppn,
    input logic info_ok,  // translated without fault
    input logic info_hit,  // the lookup at the block's first instruction hit
    input logic [BLOCK_OFF_W-1:0] info_len,

    // Micro-ops taken by the queue from the I-cache path in this cycle, of
    // those offered
    input logic [IN_W-1:0] in_valid,
    input logic [IN_W-1:0] in_offer,
    input uop_t in_uop[IN_W],
    input logic uc_wr,  // the micro-op path wrote the queue in this cycle
    input wh_ftq_ptr_t uc_wr_ptr,

    // Line to install
    output logic line_valid,
    output logic [SET_W-1:0] line_set,
    output logic [TAG_W-1:0] line_tag,
    output logic [DATA_W-1:0] line_data,
    output logic line_next_valid,  // line installed in the next cycle
    output logic [SET_W-1:0] line_next_set,
    output logic ready,  // the I-cache path may write the queue

    // Block of the last micro-op taken in this cycle
    output logic [BLOCK_OFF_W-1:0] wr_last_len,
    output logic wr_last_len_ok,

    // First instruction of a block, seen from the I-cache path
    output logic first_valid,
    output logic [14:1] first_idx,  // VA[14:1] of the block start
    output logic first_in  // the block's first instruction starts 2 bytes in
);

  localparam int unsigned INFO_W = $clog2(INFO_N);
  localparam int unsigned CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned IC_SET_W = $clog2(CFG.ic_sets);
  localparam int unsigned DROP_CNT_W = $clog2(DROP_HIST + 2);
  localparam int unsigned GROUP_BLOCKS = 2;  // blocks in a decode group, as the aligner forms them
  localparam int unsigned EMIT_N = GROUP_BLOCKS + 1;  // lines closed in a cycle
  localparam int unsigned OUT_N = 6;  // install queue entries
  localparam int unsigned ROOM_W = $clog2(OUT_N + 2 * IN_W + 2);

  if (DROP_HIST < 3) begin : gen_drop_hist_check
    $error("wh_uop_cache_build: DROP_HIST must hold at least three drops");
  end

  typedef logic [DROP_CNT_W-1:0] drop_cnt_t;
  typedef logic [IC_SET_W-1:0] ic_set_t;

  typedef struct packed {
    logic valid;
    wh_ftq_ptr_t ptr;
    logic [PPN_W-1:0] ppn;
    logic ok;
    logic hit;
    logic [BLOCK_OFF_W-1:0] len;
    drop_cnt_t drops;  // I-cache line drops since the lookup, saturating
  } info_t;

  typedef struct packed {
    logic open;
    logic skip;  // a copy is already cached, do not install
    logic [CNT_W-1:0] cnt;
    wh_ftq_ptr_t ptr;
    logic [VA_W-1:0] base;
    logic [VA_W-1:0] next_pc;
    logic [PA_W-1:0] pa;
    uc_slot_t [SLOTS-1:0] slot;
  } line_buf_t;

  // ---------------------------------------------------------------------------
  // I-CACHE LINE DROPS
  // ---------------------------------------------------------------------------
  // Micro-ops can sit in the aligner and decoder for any time behind a full
  // queue, so a fixed window of drops cannot cover them. Each block record
  // counts the drops since its lookup, and the last DROP_HIST drops are kept
  // with their sets. A micro-op is not built when one of those drops hit its
  // line or the next, or when its block saw more drops than are kept. The
  // lookup comes a cycle before the I-cache reads the block, so every drop
  // after the read is counted.
  wh_ic_inval_t [1:0] inval_stage_q;
  wh_ic_inval_t [1:0] inval_prep_q;
  ic_set_t [DROP_HIST-1:0] drop_set_q;  // newest first
  logic [1:0] drop_new;

  assign drop_new = {inval_stage_q[1].valid, inval_stage_q[0].valid};

  always_ff @(posedge clk) begin
    unique case (drop_new)
      2'b00: drop_set_q <= drop_set_q;
      2'b01: drop_set_q <= {drop_set_q[DROP_HIST-2:0], inval_stage_q[0].set[IC_SET_W-1:0]};
      2'b10: drop_set_q <= {drop_set_q[DROP_HIST-2:0], inval_stage_q[1].set[IC_SET_W-1:0]};
      default:
      drop_set_q <= {
        drop_set_q[DROP_HIST-3:0],
        inval_stage_q[1].set[IC_SET_W-1:0],
        inval_stage_q[0].set[IC_SET_W-1:0]
      };
    endcase
  end

  function automatic drop_cnt_t drops_add(input drop_cnt_t count, input logic [1:0] added);
    logic [DROP_CNT_W:0] sum;
    sum = {1'b0, count} + (DROP_CNT_W + 1)'(added[0]) + (DROP_CNT_W + 1)'(added[1]);
    if (sum > (DROP_CNT_W + 1)'(DROP_HIST + 1)) begin
      sum = (DROP_CNT_W + 1)'(DROP_HIST + 1);
    end
    return drop_cnt_t'(sum);
  endfunction

  // ---------------------------------------------------------------------------
  // BLOCK TRANSLATIONS
  // ---------------------------------------------------------------------------
  info_t info_q[INFO_N];
  logic [INFO_W-1:0] info_rr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < INFO_N; i++) begin
        info_q[i] <= '0;
      end
      info_rr_q <= '0;
    end else begin
      for (int i = 0; i < INFO_N; i++) begin
        info_q[i].drops <= drops_add(info_q[i].drops, drop_new);
      end

      if (flush.valid) begin
        // Older blocks keep their records, because their micro-ops may still
        // be in the two stages below.
        for (int i = 0; i < INFO_N; i++) begin
          if (fence_i || !ftq_older(info_q[i].ptr, flush.ptr)) begin
            info_q[i].valid <= 1'b0;
          end
        end
      end

      // The lookup leaves out every block that the flush removes, so a record
      // of a flush cycle is of a kept block. An override flushes from the
      // block after the one it replaces, which is often a redirect's target.
      if (info_valid && !fence_i) begin
        logic found;
        found = 1'b0;
        for (int i = 0; i < INFO_N; i++) begin
          if (info_q[i].valid && info_q[i].ptr == info_ptr) begin
            found = 1'b1;
            info_q[i] <= '{
                1'b1,
                info_ptr,
                info_ppn,
                info_ok,
                info_hit,
                info_len,
                drops_add(info_q[i].drops, drop_new)
            };
          end
        end
        // A new record also counts the drop of the cycle before the lookup.
        if (!found) begin
          info_q[info_rr_q] <= '{
              1'b1,
              info_ptr,
              info_ppn,
              info_ok,
              info_hit,
              info_len,
              drops_add('0, drop_new)
          };
          info_rr_q <= info_rr_q + INFO_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INCOMING MICRO-OPS
  // ---------------------------------------------------------------------------
  // The micro-ops reach this port late in the cycle, so they are registered
  // first and prepared in a second stage. A line is written 5 cycles after
  // the queue write that closes it at the earliest. Drops up to the cycle
  // before the queue write are found through the block record in the
  // preparation. Later ones are kept for the two stages and applied to the
  // open line in the assembly, so that no line read before a drop installs
  // after it.
  //
  // A flush, the backend's included, keeps the micro-ops of blocks older than
  // its first dropped block. They were taken by the queue and are the code at
  // their addresses, and a block ended by a redirect would otherwise never be
  // built, so the next redirect to its start would miss. A FENCE.I or a
  // change of the enable drops everything, since the code may have changed.
  typedef struct packed {
    uc_uop_t pack;  // without its position and target
    logic [VA_W-1:0] pc;
    logic [VA_W-1:0] target;
    wh_ftq_ptr_t ptr;
    logic [BLOCK_OFF_W-1:0] off;
    logic exc;
  } staged_t;

  typedef struct packed {
    uc_uop_t pack;  // without its position
    logic par;  // parity of the packed micro-op
    logic [VA_W-1:0] pc;
    logic [VA_W-1:0] next_pc;
    wh_ftq_ptr_t ptr;
    logic [PPN_W-1:0] ppn;
    logic found;  // the block's translation is known
    logic hit;  // the block's first lookup hit
    logic stale;  // its I-cache line or the next was dropped since the lookup
    logic bad;
    logic last;  // last micro-op of its block
    logic jump;  // a transfer other than a conditional branch
    logic same_ptr;  // same block as the micro-op before it in the group
    logic contig;  // starts where the micro-op before it in the group ends
    logic [14:1] first_idx;
    logic first_in;
  } prepared_t;

  function automatic info_t info_of(input info_t table_q[INFO_N], input wh_ftq_ptr_t ptr);
    info_t found;
    found = '0;
    for (int i = 0; i < INFO_N; i++) begin
      if (table_q[i].valid && table_q[i].ptr == ptr) begin
        found = table_q[i];
      end
    end
    return found;
  endfunction

  logic [IN_W-1:0] stage_valid_q;
  staged_t stage_q[IN_W];
  logic [IN_W-1:0] prep_valid_q;
  logic end_stage_q;  // the open line ends after these micro-ops
  logic end_prep_q;
  logic flush_ends;
  logic uc_stage_q;  // the micro-op path wrote part of a block behind these
  logic uc_prep_q;
  wh_ftq_ptr_t uc_stage_ptr_q;
  wh_ftq_ptr_t uc_prep_ptr_q;

  // A rewind into a block past its start keeps that block's start delivered.
  function automatic logic rewind_keeps(input wh_flush_t f, input wh_ftq_ptr_t ptr);
    return f.valid && (f.src == FL_WATCHDOG || f.src == FL_REFETCH) && !f.all && f.off != '0 && ptr == f.ptr;
  endfunction

  prepared_t prep_q[IN_W];
  prepared_t prep_n[IN_W];

  // Block of the last micro-op of this cycle, for the restart point. It is
  // read only when the queue takes the group, so the offer is enough, and
  // the queue's ready stays off the record search.
  wh_ftq_ptr_t last_ptr;
  /* verilator lint_off UNUSEDSIGNAL */  // only the length and the match are needed
  info_t last_info;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    last_ptr = wh_ftq_ptr_t'(in_uop[0].ftq_ptr);
    for (int j = 1; j < IN_W; j++) begin
      if (in_offer[j]) begin
        last_ptr = wh_ftq_ptr_t'(in_uop[j].ftq_ptr);
      end
    end
  end

  assign last_info = info_of(info_q, last_ptr);
  assign wr_last_len = in_offer[0] ? last_info.len : '0;
  assign wr_last_len_ok = in_offer[0] && last_info.valid;

  // No micro-op of an older block follows a backend flush or a rewind, nor a
  // write from the micro-op path, so a marker behind the last ones in flight
  // closes the open line. Otherwise it would wait for the I-cache path's next
  // block, which may come much later, after its pointer has been reused.
  assign flush_ends = flush.valid &&
      (flush.all || flush.src == FL_WATCHDOG || flush.src == FL_REFETCH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_stage_q <= 1'b0;
      end_prep_q  <= 1'b0;
    end else begin
      end_stage_q <= en && !fence_i && (uc_wr || flush_ends);
      end_prep_q  <= en && !fence_i && end_stage_q;
    end
  end

  logic uc_stage_kept;
  assign uc_stage_kept = !uc_killed(flush, uc_stage_ptr_q) || rewind_keeps(flush, uc_stage_ptr_q);

  // A block that the micro-op path wrote in part counts as seen, so that the
  // I-cache path's micro-ops after a handover inside it start no line there.
  // Such a line would only take a way, since lookups ask at block starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uc_stage_q <= 1'b0;
      uc_prep_q  <= 1'b0;
    end else begin
      uc_stage_q <= en && !fence_i && uc_wr && !uc_killed(flush, uc_wr_ptr);
      uc_prep_q  <= en && !fence_i && uc_stage_q && uc_stage_kept;
    end
  end

  always_ff @(posedge clk) begin
    uc_stage_ptr_q <= uc_wr_ptr;
    uc_prep_ptr_q  <= uc_stage_ptr_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      prep_valid_q  <= '0;
    end else if (!en || fence_i) begin
      stage_valid_q <= '0;
      prep_valid_q  <= '0;
    end else if (flush.valid) begin
      for (int j = 0; j < IN_W; j++) begin
        stage_valid_q[j] <= in_valid[j] && ftq_older(wh_ftq_ptr_t'(in_uop[j].ftq_ptr), flush.ptr);
        prep_valid_q[j]  <= stage_valid_q[j] && ftq_older(stage_q[j].ptr, flush.ptr);
      end
    end else begin
      stage_valid_q <= in_valid;
      prep_valid_q  <= stage_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inval_stage_q <= '0;
      inval_prep_q  <= '0;
    end else begin
      inval_stage_q <= ic_inval;
      inval_prep_q  <= inval_stage_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < IN_W; j++) begin
      stage_q[j].pack <= '0;
      stage_q[j].pack.len <= in_uop[j].len;
      stage_q[j].pack.rvc <= in_uop[j].rvc;
      stage_q[j].pack.fused <= in_uop[j].fused;
      stage_q[j].pack.fuse <= in_uop[j].fuse;
      stage_q[j].pack.op <= in_uop[j].op;
      stage_q[j].pack.op2 <= in_uop[j].op2;
      stage_q[j].pack.rd <= in_uop[j].rd;
      stage_q[j].pack.rs1 <= in_uop[j].rs1;
      stage_q[j].pack.rs2 <= in_uop[j].rs2;
      stage_q[j].pack.rs3 <= in_uop[j].rs3;
      stage_q[j].pack.imm <= in_uop[j].imm;
      stage_q[j].pack.rm <= in_uop[j].rm;
      stage_q[j].pack.aq <= in_uop[j].aq;
      stage_q[j].pack.rl <= in_uop[j].rl;
      stage_q[j].pack.cfi <= in_uop[j].cfi;
      stage_q[j].pack.tgt_rel <= in_uop[j].target != '0;
      stage_q[j].pack.instr <= in_uop[j].instr;
      stage_q[j].pc <= in_uop[j].pc;
      stage_q[j].target <= in_uop[j].target;
      stage_q[j].ptr <= wh_ftq_ptr_t'(in_uop[j].ftq_ptr);
      stage_q[j].off <= in_uop[j].ftq_off;
      stage_q[j].exc <= in_uop[j].exc_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // PREPARATION
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int j = 0; j < IN_W; j++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // the block pointer is the match
      info_t info;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [VA_W-1:0] cfi_pc;
      logic page_cross;
      staged_t st;
      ic_set_t ic_line;
      logic [DROP_HIST-1:0] drop_hit;
      logic [DROP_HIST-1:0] drop_window;
      st = stage_q[j];
      info = info_of(info_q, st.ptr);

      // Drops counted by the record, matched against the micro-op's line
      ic_line = st.pc[LINE_OFF_W+:IC_SET_W];
      for (int h = 0; h < DROP_HIST; h++) begin
        drop_hit[h] = drop_set_q[h] == ic_line || drop_set_q[h] == ic_set_t'(ic_line + 1'b1);
        drop_window[h] = DROP_CNT_W'(h) < info.drops;
      end
      prep_n[j].stale = info.drops > DROP_CNT_W'(DROP_HIST) || (drop_hit & drop_window) != '0;

      cfi_pc = uc_add(st.pc, VA_W'(cfi_pos(st.pack.fused, st.pack.rvc, st.pack.cfi)), 1'b0);
      page_cross = ({1'b0, st.pc[PAGE_OFF_W-1:0]} + (PAGE_OFF_W + 1)'(st.pack.len)) >
          (PAGE_OFF_W + 1)'(1 << PAGE_OFF_W);
      prep_n[j].pack = st.pack;
      prep_n[j].pack.delta = uc_add(st.target, ~cfi_pc, 1'b1);
      prep_n[j].par = ^prep_n[j].pack;
      prep_n[j].pc = st.pc;
      prep_n[j].next_pc = uc_add(st.pc, VA_W'(st.pack.len), 1'b0);
      prep_n[j].ptr = st.ptr;
      prep_n[j].ppn = info.ppn;
      prep_n[j].found = info.valid;
      prep_n[j].hit = info.hit;
      prep_n[j].bad = !info.valid || !info.ok || st.exc || page_cross || prep_n[j].stale;
      prep_n[j].last = {1'b0, st.off} + (BLOCK_OFF_W + 1)'(st.pack.len) >= {1'b0, info.len};
      prep_n[j].jump = st.pack.cfi != CFI_NONE && st.pack.cfi != CFI_BRANCH;
      prep_n[j].same_ptr = 1'b0;
      prep_n[j].contig = 1'b0;
      if (j > 0) begin
        prep_n[j].same_ptr = st.ptr == stage_q[j-1].ptr;
        prep_n[j].contig   = st.pc == prep_n[j-1].next_pc;
      end
      prep_n[j].first_idx = 14'(st.pc[14:1] - 14'(st.off[BLOCK_OFF_W-1:1]));
      prep_n[j].first_in  = st.off == BLOCK_OFF_W'(2);
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < IN_W; j++) begin
      prep_q[j] <= prep_n[j];
    end
  end

  // Lines a group in the preparation can add to the install queue, at most
  // one a block. A new block whose first lookup hit builds no line. The first
  // block may instead continue a line that fills up and starts another.
  logic [ROOM_W-1:0] prep_starts_n;
  logic [ROOM_W-1:0] prep_starts_q;
  logic [ROOM_W-1:0] stage_starts;  // the same for the staged group, without its records

  always_comb begin
    prep_starts_n = '0;
    stage_starts  = '0;
    for (int j = 0; j < IN_W; j++) begin
      if (stage_valid_q[j] && (j == 0 || !prep_n[j].same_ptr)) begin
        stage_starts = stage_starts + ROOM_W'(1);
        if (!prep_n[j].bad && (j == 0 || !prep_n[j].hit)) begin
          prep_starts_n = prep_starts_n + ROOM_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_starts_q <= '0;
    end else if (!en || fence_i) begin
      prep_starts_q <= '0;
    end else begin
      prep_starts_q <= prep_starts_n;
    end
  end

  // ---------------------------------------------------------------------------
  // LINE ASSEMBLY
  // ---------------------------------------------------------------------------
  // A line starts only at the first micro-op of a block or right after a full
  // line, so that it begins where a lookup at the restart point can find it.
  // A group holds micro-ops of at most two blocks, so it starts at most two
  // lines and closes at most three: the line left open before it and the two
  // it starts.
  logic buf_open_q;
  line_buf_t buf_data_q;
  line_buf_t buf_n;
  logic seen_valid_q;
  wh_ftq_ptr_t seen_ptr_q;
  logic seen_valid_n;
  wh_ftq_ptr_t seen_ptr_n;
  logic [EMIT_N-1:0] emit_taken;  // queue entries the closed lines take
  logic [EMIT_N-1:0] emit;  // closed lines that go on to install
  /* verilator lint_off UNUSEDSIGNAL */  // the assembly state of a closed line
  line_buf_t emit_buf[EMIT_N];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EMIT_N-1:0] emit_ok;  // the closed line may install, after this cycle's drop and flush
  logic emit_over;  // a fourth line closed
  logic first_n;
  wh_ftq_ptr_t first_ptr_n;
  logic [14:1] first_idx_n;
  logic first_in_n;

  // Micro-op cache sets cleared by an I-cache line: its own and the one before
  function automatic logic inval_hits(input wh_ic_inval_t [1:0] inval, input logic [SET_W-1:0] set);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (inval[i].valid && (set == inval[i].set[SET_W-1:0] ||
                             set == SET_W'(inval[i].set[SET_W-1:0] - SET_W'(1)))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic inval_recent(input logic [SET_W-1:0] set);
    return inval_hits(ic_inval, set) || inval_hits(inval_stage_q, set) ||
        inval_hits(inval_prep_q, set);
  endfunction

  always_comb begin
    line_buf_t b;
    logic new_blk;
    logic cont;
    logic full;
    logic can_start;
    uc_slot_t s;
    prepared_t pr;
    new_blk = 1'b0;
    cont = 1'b0;
    full = 1'b0;
    can_start = 1'b0;
    s = '0;
    b = buf_data_q;
    b.open = buf_open_q;
    seen_valid_n = seen_valid_q;
    seen_ptr_n = seen_ptr_q;
    emit = '0;
    emit_over = 1'b0;
    for (int e = 0; e < EMIT_N; e++) begin
      emit_buf[e] = '0;
    end
    emit_ok = '0;
    first_n = 1'b0;
    first_ptr_n = '0;
    first_idx_n = '0;
    first_in_n = 1'b0;

    for (int j = 0; j < IN_W; j++) begin
      pr = prep_q[j];
      if (prep_valid_q[j]) begin
        // The group is contiguous, so the micro-op before this one was the
        // last one seen and the last one appended to an open line.
        if (j == 0) begin
          new_blk = !(seen_valid_q && seen_ptr_q == pr.ptr);
          cont = b.open && !new_blk && pr.pc == b.next_pc;
        end else begin
          new_blk = !pr.same_ptr;
          cont = b.open && !new_blk && pr.contig;
        end
        if (new_blk && !first_n) begin
          first_n = 1'b1;
          first_ptr_n = pr.ptr;
          first_idx_n = pr.first_idx;
          first_in_n = pr.first_in;
        end
        seen_valid_n = 1'b1;
        seen_ptr_n = pr.ptr;
        full = b.cnt == CNT_W'(SLOTS);
        can_start = !pr.bad && (new_blk || (cont && full));
        // A line whose block lost its translation record, or whose next
        // micro-op is stale, is dropped rather than installed short, since a
        // shorter copy would block the full one.
        if (b.open && (!cont || full || pr.bad)) begin
          if (!b.skip && b.cnt != '0 && (new_blk || (pr.found && !pr.stale))) begin
            if (!emit[0]) begin
              emit[0] = 1'b1;
              emit_buf[0] = b;
            end else if (!emit[1]) begin
              emit[1] = 1'b1;
              emit_buf[1] = b;
            end else if (!emit[2]) begin
              emit[2] = 1'b1;
              emit_buf[2] = b;
            end else begin
              emit_over = 1'b1;
            end
          end
          b.open = 1'b0;
        end
        if (!b.open && can_start) begin
          b = '0;
          b.open = 1'b1;
          b.skip = new_blk && pr.hit;
          b.ptr = pr.ptr;
          b.base = pr.pc;
          b.pa = {pr.ppn, pr.pc[PAGE_OFF_W-1:0]};
        end
        if (b.open) begin
          s.uop = pr.pack;
          s.uop.rel = pr.pc[REL_W-1:0] - b.base[REL_W-1:0];
          s.par = pr.par ^ (^s.uop.rel);
          b.slot[b.cnt[CNT_W-2:0]] = s;
          b.cnt = b.cnt + CNT_W'(1);
          b.next_pc = pr.next_pc;
          // No path from the line's start runs past a jump, so a block that
          // was predicted through one ends the line there and leaves the
          // ways of the set to lines that can hit.
          if (pr.last || pr.jump) begin
            if (!b.skip) begin
              if (!emit[0]) begin
                emit[0] = 1'b1;
                emit_buf[0] = b;
              end else if (!emit[1]) begin
                emit[1] = 1'b1;
                emit_buf[1] = b;
              end else if (!emit[2]) begin
                emit[2] = 1'b1;
                emit_buf[2] = b;
              end else begin
                emit_over = 1'b1;
              end
            end
            b.open = 1'b0;
          end
        end
      end
    end

    if (end_prep_q && b.open) begin
      if (!b.skip && b.cnt != '0) begin
        if (!emit[0]) begin
          emit[0] = 1'b1;
          emit_buf[0] = b;
        end else if (!emit[1]) begin
          emit[1] = 1'b1;
          emit_buf[1] = b;
        end else if (!emit[2]) begin
          emit[2] = 1'b1;
          emit_buf[2] = b;
        end else begin
          emit_over = 1'b1;
        end
      end
      b.open = 1'b0;
    end

    // Lines of an I-cache line dropped since their micro-ops reached the
    // queue are not installed. A line hit by an earlier drop leaves its entry
    // empty, so that no drop steers the line data. A drop or flush of this
    // cycle arrives late, so it only marks the closed line.
    if (b.open && inval_recent(b.base[LINE_OFF_W+:SET_W])) begin
      b.open = 1'b0;
    end
    emit_taken = emit;
    for (int e = 0; e < EMIT_N; e++) begin
      logic [SET_W-1:0] set;
      set = emit_buf[e].base[LINE_OFF_W+:SET_W];
      if (inval_hits(inval_stage_q, set) || inval_hits(inval_prep_q, set)) begin
        emit[e] = 1'b0;
      end
      emit_ok[e] = !inval_hits(ic_inval, set) &&
          !(flush.valid && !ftq_older(emit_buf[e].ptr, flush.ptr));
    end

    if (uc_prep_q) begin
      seen_valid_n = 1'b1;
      seen_ptr_n   = uc_prep_ptr_q;
    end

    // The line of an older block stays open, and closes with the first
    // micro-op of another block, at the end it really has.
    if (!en || fence_i) begin
      b.open = 1'b0;
      emit = '0;
      emit_taken = '0;
      seen_valid_n = 1'b0;
      first_n = 1'b0;
    end else if (flush.valid) begin
      if (!ftq_older(b.ptr, flush.ptr)) begin
        b.open = 1'b0;
      end
      if (!ftq_older(seen_ptr_n, flush.ptr) && !rewind_keeps(flush, seen_ptr_n)) begin
        seen_valid_n = 1'b0;
      end
      if (!ftq_older(first_ptr_n, flush.ptr)) begin
        first_n = 1'b0;
      end
    end

    buf_n = b;
  end

  // ---------------------------------------------------------------------------
  // INSTALL QUEUE
  // ---------------------------------------------------------------------------
  // The first entry installs in every cycle and every waiting line moves up
  // by one. Closed lines go behind the waiting ones and never straight into
  // the first entry, so the array reads the tags of a line's set a cycle
  // before the line installs. Six entries keep the write of every line within
  // 9 cycles of the queue write that closed it, so a lookup 8 cycles after
  // that micro-op reached the delivery port finds the line.
  typedef struct packed {
    logic [SET_W-1:0]  set;
    logic [TAG_W-1:0]  tag;
    logic [DATA_W-1:0] data;
  } out_line_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the assembly state of a closed line
  function automatic out_line_t out_of(input line_buf_t lb);
    out_line_t o;
    uc_head_t  head;
    head.cnt = SLOT_CNT_W'(lb.cnt);
    head.cnt_par = ^head.cnt;
    o.set = lb.base[LINE_OFF_W+:SET_W];
    o.tag = {lb.pa[PA_W-1:LINE_OFF_W+SET_W], lb.pa[LINE_OFF_W-1:1]};
    o.data = {head, lb.slot};
    return o;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [OUT_N-1:0] out_used_q;  // the entry holds a line
  logic [OUT_N-1:0] out_ok_q;  // the entry's line may install
  out_line_t out_q[OUT_N];
  logic [OUT_N-1:0] out_used_n;
  logic [OUT_N-1:0] out_ok_n;
  out_line_t out_n[OUT_N];
  out_line_t emit_line[EMIT_N];
  logic [ROOM_W-1:0] out_base;  // entry of the first line closed in this cycle

  for (genvar e = 0; e < EMIT_N; e++) begin : g_emit_line
    assign emit_line[e] = out_of(emit_buf[e]);
  end

  // The entries the closed lines take follow from the registered use bits
  // alone, so neither the drops nor the flush steer the line data. A waiting
  // line that a drop hits moves up as usual and is only marked.
  always_comb begin
    out_base = ROOM_W'(1);
    for (int i = 2; i < OUT_N; i++) begin
      if (out_used_q[i]) begin
        out_base = ROOM_W'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < OUT_N; i++) begin
      out_n[i] = '0;
      out_used_n[i] = 1'b0;
      out_ok_n[i] = 1'b0;
      if (ROOM_W'(i) < out_base) begin
        if (i + 1 < OUT_N) begin
          out_n[i] = out_q[i+1];
          out_used_n[i] = out_used_q[i+1];
          out_ok_n[i] = out_ok_q[i+1] && !inval_hits(ic_inval, out_q[i+1].set);
        end
      end else begin
        for (int e = 0; e < EMIT_N; e++) begin
          if (ROOM_W'(i) == out_base + ROOM_W'(e)) begin
            out_n[i] = emit_line[e];
            out_used_n[i] = emit[e];
            out_ok_n[i] = emit_ok[e];
          end
        end
      end
    end
    if (!en || fence_i) begin
      out_used_n = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // ADMISSION
  // ---------------------------------------------------------------------------
  // The I-cache path writes the queue only while every line that can close
  // up to this group's lines still finds an entry. The lines to come are the
  // open line, one a block of the two groups in flight and two for the new
  // group. The queue frees three entries before the new group closes its
  // lines, two cycles after the write. The first entry takes no closed line,
  // so it counts as taken when it is free.
  logic [ROOM_W-1:0] out_coming;

  assign out_coming = ROOM_W'(buf_open_q && !buf_data_q.skip) + prep_starts_q + stage_starts;
  assign ready = !en || out_coming + out_base <= ROOM_W'(OUT_N);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_open_q <= 1'b0;
      seen_valid_q <= 1'b0;
      out_used_q <= '0;
      out_ok_q <= '0;
      first_valid <= 1'b0;
    end else begin
      first_valid <= first_n;
      buf_open_q <= buf_n.open;
      seen_valid_q <= seen_valid_n;
      out_used_q <= out_used_n;
      out_ok_q <= out_ok_n;
    end
  end

  always_ff @(posedge clk) begin
    buf_data_q <= buf_n;
    seen_ptr_q <= seen_ptr_n;
    first_idx  <= first_idx_n;
    first_in   <= first_in_n;
    for (int i = 0; i < OUT_N; i++) begin
      out_q[i] <= out_n[i];
    end
  end

  assign line_valid = out_used_q[0] && out_ok_q[0];
  assign line_set = out_q[0].set;
  assign line_tag = out_q[0].tag;
  assign line_data = out_q[0].data;
  assign line_next_valid = out_used_q[1];
  assign line_next_set = out_q[1].set;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [ROOM_W-1:0] group_blocks;
  logic emit_lost;  // a closed line past the last entry

  always_comb begin
    emit_lost = 1'b0;
    for (int e = 0; e < EMIT_N; e++) begin
      if (emit_taken[e] && out_base + ROOM_W'(e) >= ROOM_W'(OUT_N)) begin
        emit_lost = 1'b1;
      end
    end
    group_blocks = '0;
    for (int j = 0; j < IN_W; j++) begin
      if (in_valid[j] && (j == 0 || in_uop[j].ftq_ptr != in_uop[j-1].ftq_ptr)) begin
        group_blocks = group_blocks + ROOM_W'(1);
      end
    end
  end

  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) buf_open_q |-> buf_data_q.cnt <= CNT_W'(SLOTS));
  a_in_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid & (in_valid + 1'b1)) == '0);
  a_prep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    (prep_valid_q & (prep_valid_q + 1'b1)) == '0);
  a_line_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) emit[0] |-> emit_buf[0].cnt != '0);
  a_lines_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) (emit_taken & (emit_taken + 1'b1)) == '0);
  a_three_lines_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) !emit_over);
  a_group_two_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) group_blocks <= ROOM_W'(GROUP_BLOCKS));
  a_line_finds_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !emit_lost);
  a_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    info_valid && flush.valid |-> !flush.all && ftq_older(
      info_ptr, flush.ptr
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

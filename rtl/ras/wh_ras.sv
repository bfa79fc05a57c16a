// Return stack: speculative linked stack in flops over the shadow call stack, with checkpoints for the BPU.
module wh_ras
  import wh_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_BUILD,
    parameter type train_t = wh_train_t,
    parameter type restart_t = wh_restart_t,
    parameter type act_t = wh_ras_act_t,
    parameter type ckpt_t = wh_ras_ckpt_t
) (
    input logic clk,
    input logic rst_n,

    // Only the redirecting instruction's fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t restart,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ras_en,

    // BPU
    input  logic  act_valid,
    input  act_t  act,
    input  logic  ovr_valid,
    // A restore reads the state bits and the top entry.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ckpt_t ovr_ckpt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  act_t  ovr_act,
    input  logic  ckpt_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ckpt_t ckpt_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output ckpt_t ckpt,
    output logic  full,

    // Retired blocks
    input  logic   train_valid,
    output logic   train_ready,
    input  train_t train,

    // Call-graph walker
    input logic walk_rd_valid,
    input wh_ras_frame_t walk_rd_frame,
    output logic walk_rsp_valid,
    output wh_ras_frame_rsp_t walk_rsp,
    output logic walk_restore_valid,
    output logic [RAS_FRAME_ALLOC_W-1:0] walk_restore_alloc,

    // Caller frame of the block in the BPU's P2 stage
    input logic call_rd_valid,
    input wh_ras_frame_t call_rd_frame,
    output wh_ras_frame_rsp_t call_rsp,

    output wh_err_t err,
    output logic ev_mismatch
);

  localparam int unsigned SLOTS = CFG.ras_entries;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ALLOC_W = SLOT_W + 3;
  localparam int unsigned SHADOW_IDX_W = $clog2(CFG.shadow_entries);
  localparam int unsigned DEPTH_W = SHADOW_IDX_W + 2;
  localparam int unsigned WORD_ENTRIES = 4;
  localparam int unsigned WORD_IDX_W = SHADOW_IDX_W - 2;
  localparam int unsigned HELD = 8;
  localparam int unsigned WALK_FRAMES = SLOTS / 2;  // committed frames under each top for the walker
  localparam int unsigned FAR = (WALK_FRAMES > 2 * WORD_ENTRIES) ?
      2 * (WALK_FRAMES / WORD_ENTRIES - 2) : 0;
  localparam int unsigned WALK_WORDS = HELD + FAR;
  localparam int unsigned TARGET_W = VA_W - 1;  // call targets drop their zero bit

  // Every call in flight sits in a block that the FTQ holds, or in the
  // training path (the FTQ's training register, the shadow stack's skid and
  // its update stage). Allocation numbers must tell ages apart over twice
  // that span, since a checkpoint's top may lie as far behind the commit
  // point as the calls in flight ahead of it.
  localparam int unsigned TRAIN_BLOCKS = 3;
  localparam int unsigned FLIGHT_MAX = CFG.ftq_entries + TRAIN_BLOCKS;

  typedef logic [ALLOC_W-1:0] alloc_t;
  typedef logic [DEPTH_W-1:0] depth_t;

  // A call on the stack: its allocation number and absolute depth
  typedef struct packed {
    alloc_t alloc;
    depth_t depth;
  } link_t;

  typedef struct packed {
    link_t  top;
    alloc_t next_alloc;
  } state_t;

  typedef struct packed {
    logic valid;
    logic [VA_W-1:0] addr;
  } entry_t;

  localparam int unsigned STATE_USED = $bits(state_t);

  // ---------------------------------------------------------------------------
  // SHADOW STACK
  // ---------------------------------------------------------------------------
  logic [HELD-1:0] held_valid;
  logic [WORD_IDX_W-1:0] held_tag[HELD];
  logic [WORD_ENTRIES-1:0][VA_W-1:0] held_data[HELD];
  logic [WALK_WORDS-1:0] walk_valid;
  logic [WORD_IDX_W-1:0] walk_tag[WALK_WORDS];
  logic [WORD_ENTRIES-1:0][VA_W-1:0] walk_data[WALK_WORDS];
  logic [WORD_ENTRIES-1:0][TARGET_W-1:0] walk_target[WALK_WORDS];
  depth_t sh_depth;
  logic [SHADOW_IDX_W:0] sh_count;
  logic sh_unsynced;
  depth_t sh_floor;
  depth_t sh_offset;
  depth_t sh_clamp_depth;
  logic call_commit;
  depth_t spec_cursor;

  wh_ras_shadow #(
      .CFG(CFG),
      .train_t(train_t),
      .FAR(FAR)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .spec_cursor(spec_cursor),
      .held_valid(held_valid),
      .held_tag(held_tag),
      .held_data(held_data),
      .depth(sh_depth),
      .count(sh_count),
      .unsynced(sh_unsynced),
      .sync_floor(sh_floor),
      .offset(sh_offset),
      .clamp_depth(sh_clamp_depth),
      .call_commit(call_commit),
      .walk_valid(walk_valid),
      .walk_tag(walk_tag),
      .walk_data(walk_data),
      .walk_target(walk_target),
      .err(err),
      .ev_mismatch(ev_mismatch)
  );

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  state_t cur_q;
  alloc_t commit_alloc_q;  // oldest call not yet committed
  logic [VA_W-1:0] slot_addr_q[SLOTS];
  logic [TARGET_W-1:0] slot_target_q[SLOTS];  // entry of the called function
  link_t slot_link_q[SLOTS];
  alloc_t slot_alloc_q[SLOTS];  // call the slot holds
  logic [VA_W-1:0] slot_below_q[SLOTS];  // return address of the call below
  logic [SLOTS-1:0] slot_below_known_q;  // slot_below_q was written from a valid entry
  logic [SLOTS-1:0] slot_whole_q;  // written by a push, not by a restore

  logic rs_valid_q;
  logic rs_commit_q;
  wh_cfi_e rs_cfi_q;
  logic [BLOCK_OFF_W:0] rs_end_off_q;  // end of the redirecting instruction in its block
  logic [TARGET_W-1:0] rs_target_q;

  logic ovr_valid_q;
  state_t ovr_state_q;
  wh_ras_op_e ovr_op_q;
  logic [VA_W-1:0] ovr_addr_q;
  logic [TARGET_W-1:0] ovr_target_q;

  // Allocation numbers run three bits past the slot index so that age
  // compares stay exact over every reference a live checkpoint can hold.
  // A push takes the slot of its number whether or not the call there has
  // committed, so calls in flight may outnumber the slots. The oldest then
  // lose their slots, and a slot's lap bits tell such a call from the one
  // that took its slot.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SLOT_W-1:0] slot_of(alloc_t a);
    return a[SLOT_W-1:0];
  endfunction

  function automatic logic [ALLOC_W-SLOT_W-1:0] lap_of(alloc_t a);
    return a[ALLOC_W-1:SLOT_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Calls allocated and not committed below next_alloc
  function automatic alloc_t in_flight(alloc_t next_alloc);
    return next_alloc - commit_alloc_q;
  endfunction

  // A live call whose slot a younger push took over
  function automatic logic is_lost(alloc_t a);
    return lap_of(slot_alloc_q[slot_of(a)]) != lap_of(a);
  endfunction

  // ---------------------------------------------------------------------------
  // COMMITTED LOOKUP
  // ---------------------------------------------------------------------------
  // A depth of the committed region, in speculative numbering, read from the
  // words the shadow stack holds. Outside its window, in the unsynchronized
  // region or in a word not held, nothing is predicted. Each held entry gets
  // its speculative depth and whether it may be read from registers ahead of
  // the lookup, so that a restored depth meets only an equality compare.
  localparam int unsigned HELD_ENTRIES = HELD * WORD_ENTRIES;

  typedef logic [SHADOW_IDX_W-1:0] ring_t;

  depth_t sh_reach;  // entries readable at and below the top
  depth_t held_spec[HELD_ENTRIES];
  depth_t held_above[HELD_ENTRIES];  // depth whose pop reads the entry
  logic [HELD_ENTRIES-1:0] held_usable;
  logic [VA_W-1:0] held_value[HELD_ENTRIES];

  always_comb begin
    sh_reach = depth_t'(sh_count);
    if (sh_unsynced && (sh_depth - sh_floor) < sh_reach) begin
      sh_reach = sh_depth - sh_floor;
    end
  end

  // An entry lies in the lap of the committed top, or in the one before when
  // its place in the ring is above the top's.
  depth_t sh_offset_up;

  assign sh_offset_up = sh_offset + depth_t'(1);

  // The walker's entries, the held words' first, take the same depths. Their
  // window is the whole surviving stack, since the walker port answers no
  // committed frame while the stack is unsynchronized.
  localparam int unsigned WALK_ENTRIES = WALK_WORDS * WORD_ENTRIES;

  depth_t walk_spec[WALK_ENTRIES];
  logic [WALK_ENTRIES-1:0] walk_in_window;
  logic [VA_W-1:0] walk_value[WALK_ENTRIES];
  logic [TARGET_W-1:0] walk_call[WALK_ENTRIES];

  always_comb begin
    for (int h = 0; h < WALK_WORDS; h++) begin
      for (int k = 0; k < WORD_ENTRIES; k++) begin
        ring_t  place;
        ring_t  below_top;
        logic   earlier_lap;
        depth_t spec;
        place = {walk_tag[h], 2'(k)};
        below_top = ring_t'(sh_depth) - place;
        earlier_lap = place > ring_t'(sh_depth);
        spec = {sh_depth[DEPTH_W-1:SHADOW_IDX_W], place} + sh_offset;
        spec[DEPTH_W-1:SHADOW_IDX_W] = spec[DEPTH_W-1:SHADOW_IDX_W] - 2'(earlier_lap);
        walk_spec[h*WORD_ENTRIES+k] = spec;
        walk_in_window[h*WORD_ENTRIES+k] = walk_valid[h] &&
            {1'b0, below_top} < sh_count;
        walk_value[h*WORD_ENTRIES+k] = walk_data[h][k];
        walk_call[h*WORD_ENTRIES+k] = walk_target[h][k];
      end
    end
  end

  always_comb begin
    for (int h = 0; h < HELD; h++) begin
      for (int k = 0; k < WORD_ENTRIES; k++) begin
        ring_t  place;
        ring_t  below_top;
        logic   earlier_lap;
        depth_t same_lap;
        depth_t spec;
        depth_t above;
        place = {held_tag[h], 2'(k)};
        below_top = ring_t'(sh_depth) - place;
        earlier_lap = place > ring_t'(sh_depth);
        same_lap = {sh_depth[DEPTH_W-1:SHADOW_IDX_W], place};
        spec = same_lap + sh_offset;
        above = same_lap + sh_offset_up;
        spec[DEPTH_W-1:SHADOW_IDX_W] = spec[DEPTH_W-1:SHADOW_IDX_W] - 2'(earlier_lap);
        above[DEPTH_W-1:SHADOW_IDX_W] = above[DEPTH_W-1:SHADOW_IDX_W] - 2'(earlier_lap);
        held_spec[h*WORD_ENTRIES+k] = spec;
        held_above[h*WORD_ENTRIES+k] = above;
        held_usable[h*WORD_ENTRIES+k] = held_valid[h] && depth_t'(below_top) < sh_reach;
        held_value[h*WORD_ENTRIES+k] = held_data[h][k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STACK VIEW
  // ---------------------------------------------------------------------------
  // The top of a state and the call below it. A live link reads its slot, and
  // every other link the committed stack. Each slot keeps a copy of the return
  // address of the call below, which is exact while that call holds its slot,
  // so a pop reads one slot. The link below a kept top lies one level under
  // it.
  typedef struct packed {
    logic top_kept;  // the top call is live and holds its slot
    logic top_lost;  // the top call is live and lost its slot
    link_t top;
    link_t below;
    entry_t entry;  // top entry, or after a pop the entry below
    entry_t out;  // top entry after the push
    logic out_lost;  // out names a call in flight without its slot
    logic lookup_pick;  // out is the committed lookup
    entry_t lookup;
    entry_t early;  // out when the lookup is not picked
  } view_t;

  // The call below a slot's own call is older, so it is live in a state that
  // holds the slot's call exactly when it has not committed. That is known
  // from registers alone. A copy taken while the call below had lost its slot
  // is never read, because a restore can write that call back.
  logic [SLOTS-1:0] below_lost;
  logic [SLOTS-1:0] below_live;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      below_lost[i] = is_lost(slot_link_q[i].alloc) || !slot_below_known_q[i];
      below_live[i] = alloc_t'(slot_link_q[i].alloc - commit_alloc_q) <
          alloc_t'(slot_alloc_q[i] - commit_alloc_q);
    end
  end

  logic [ALLOC_W-SLOT_W-1:0] slot_lap[SLOTS];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_lap[i] = lap_of(slot_alloc_q[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // RESTORE
  // ---------------------------------------------------------------------------
  // In the cycle after a restart the restored checkpoint is bypassed, with
  // the redirecting instruction's own effect. A commit-time redirect names
  // the first instruction that did not commit, so it has none. A backend
  // restart carries no instruction address, so a call's return address is
  // formed from the block start kept in the checkpoint.
  //
  // An override is taken into registers and applied in the next cycle, in
  // which the BPU writes no P1 block anyway. The restored checkpoint arrives
  // late in its cycle, so its view is formed apart from the one of the
  // registered states and chosen last.
  state_t clamp_state;
  state_t reg_base;
  state_t rd_base;
  alloc_t reg_flight;
  alloc_t rd_flight;
  // The split top entry is read from the restored view alone.
  /* verilator lint_off UNUSEDSIGNAL */
  view_t reg_view;
  /* verilator lint_on UNUSEDSIGNAL */
  view_t rd_view;
  logic use_rd;
  state_t base;
  wh_ras_op_e eff_op;
  logic eff_pop;
  logic eff_push;
  logic [VA_W-1:0] eff_addr;
  logic [TARGET_W-1:0] eff_target;

  assign eff_pop = eff_op == RAS_POP || eff_op == RAS_POP_PUSH;
  assign eff_push = eff_op == RAS_PUSH || eff_op == RAS_POP_PUSH;

  assign clamp_state = '{
          top: '{alloc: commit_alloc_q - alloc_t'(1), depth: sh_clamp_depth},
          next_alloc: commit_alloc_q
      };

  // A checkpoint of a flushed path may lie behind the commit point.
  always_comb begin
    reg_base = cur_q;
    if (rs_valid_q) begin
      reg_base = clamp_state;
    end else if (ovr_valid_q) begin
      reg_base = ovr_state_q;
    end
    reg_flight = in_flight(reg_base.next_alloc);
    if (reg_flight[ALLOC_W-1]) begin
      reg_base.next_alloc = commit_alloc_q;
      reg_flight = '0;
    end

    rd_base   = state_t'(ckpt_rd.state[STATE_USED-1:0]);
    rd_flight = in_flight(rd_base.next_alloc);
    if (rd_flight[ALLOC_W-1]) begin
      rd_base.next_alloc = commit_alloc_q;
      rd_flight = '0;
    end
  end

  // The restored checkpoint has a view of its own, so that synthesis does not
  // fold it into the view of the registered states behind a late choice.
  (* keep_hierarchy *)
  wh_ras_view #(
      .CFG(CFG)
  ) u_reg_view (
      .top_alloc(reg_base.top.alloc),
      .top_depth(reg_base.top.depth),
      .commit_alloc(commit_alloc_q),
      .push(eff_push),
      .push_base(ovr_addr_q),
      .push_off('0),
      .keep_valid(1'b0),
      .keep_addr('0),
      .pop(eff_pop),
      .slot_addr(slot_addr_q),
      .slot_link(slot_link_q),
      .slot_lap(slot_lap),
      .slot_below(slot_below_q),
      .below_lost(below_lost),
      .below_live(below_live),
      .held_spec(held_spec),
      .held_above(held_above),
      .held_usable(held_usable),
      .held_value(held_value),
      .top_kept(reg_view.top_kept),
      .top_lost(reg_view.top_lost),
      .top_link(reg_view.top),
      .below_link(reg_view.below),
      .entry_valid(reg_view.entry.valid),
      .entry_addr(reg_view.entry.addr),
      .out_valid(reg_view.out.valid),
      .out_addr(reg_view.out.addr),
      .out_lost(reg_view.out_lost),
      .lookup_pick(reg_view.lookup_pick),
      .lookup_valid(reg_view.lookup.valid),
      .lookup_addr(reg_view.lookup.addr),
      .early_valid(reg_view.early.valid),
      .early_addr(reg_view.early.addr)
  );

  (* keep_hierarchy *)
  wh_ras_view #(
      .CFG(CFG)
  ) u_rd_view (
      .top_alloc(rd_base.top.alloc),
      .top_depth(rd_base.top.depth),
      .commit_alloc(commit_alloc_q),
      .push(eff_push),
      .push_base(ckpt_rd.start),
      .push_off(rs_end_off_q),
      .keep_valid(ckpt_rd.top_valid),
      .keep_addr(ckpt_rd.top_addr),
      .pop(eff_pop),
      .slot_addr(slot_addr_q),
      .slot_link(slot_link_q),
      .slot_lap(slot_lap),
      .slot_below(slot_below_q),
      .below_lost(below_lost),
      .below_live(below_live),
      .held_spec(held_spec),
      .held_above(held_above),
      .held_usable(held_usable),
      .held_value(held_value),
      .top_kept(rd_view.top_kept),
      .top_lost(rd_view.top_lost),
      .top_link(rd_view.top),
      .below_link(rd_view.below),
      .entry_valid(rd_view.entry.valid),
      .entry_addr(rd_view.entry.addr),
      .out_valid(rd_view.out.valid),
      .out_addr(rd_view.out.addr),
      .out_lost(rd_view.out_lost),
      .lookup_pick(rd_view.lookup_pick),
      .lookup_valid(rd_view.lookup.valid),
      .lookup_addr(rd_view.lookup.addr),
      .early_valid(rd_view.early.valid),
      .early_addr(rd_view.early.addr)
  );
  assign use_rd = rs_valid_q && ckpt_rd_valid;
  assign base   = use_rd ? rd_base : reg_base;

  always_comb begin
    eff_op = RAS_NONE;
    if (rs_valid_q) begin
      eff_op = rs_commit_q ? RAS_NONE : ras_op_of(rs_cfi_q);
    end else if (ovr_valid_q) begin
      eff_op = ovr_op_q;
    end
  end

  // Only a restored checkpoint carries a block start, and a restart without
  // one (the boot restart) pushes nothing.
  assign eff_addr   = use_rd ? ckpt_rd.start + VA_W'(rs_end_off_q) : ovr_addr_q;

  // A redirecting call's target is where the redirect resumes.
  assign eff_target = rs_valid_q ? rs_target_q : ovr_target_q;

  // ---------------------------------------------------------------------------
  // STACK AHEAD OF THE P1 BLOCK
  // ---------------------------------------------------------------------------
  typedef struct packed {
    link_t mid;  // top after the pop
    entry_t mid_entry;
    state_t out;
  } step_t;

  // The top of the view is known to be kept or not by its entry alone.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic step_t step_of(state_t b, view_t v, logic pop, logic push);
    step_t r;
    r.mid = pop ? v.below : v.top;
    r.mid_entry = v.entry;
    r.out = b;
    r.out.top = r.mid;
    if (push) begin
      r.out.top.alloc  = b.next_alloc;
      r.out.top.depth  = r.mid.depth + depth_t'(1);
      r.out.next_alloc = b.next_alloc + alloc_t'(1);
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  step_t reg_step;
  step_t rd_step;
  step_t step;
  link_t eff_mid;
  logic [VA_W-1:0] mid_addr;
  state_t out;
  entry_t out_entry;

  assign reg_step = step_of(reg_base, reg_view, eff_pop, eff_push);
  assign rd_step = step_of(rd_base, rd_view, eff_pop, eff_push);
  assign step = use_rd ? rd_step : reg_step;
  assign eff_mid = step.mid;
  assign mid_addr = step.mid_entry.addr;
  assign out = step.out;
  assign out_entry = use_rd ? rd_view.out : reg_view.out;

  // The checkpoint output takes its own copy of the step. The step that
  // feeds the slots drives every slot compare and write, and synthesis left
  // that fan-out on the path to the output.
  state_t ckpt_state;

  (* keep_hierarchy *)
  wh_ras_step #(
      .CFG(CFG)
  ) u_ckpt_step (
      .pop(eff_pop),
      .push(eff_push),
      .use_rd(use_rd),
      .rd_base(rd_base),
      .rd_top(rd_view.top),
      .rd_below(rd_view.below),
      .reg_base(reg_base),
      .reg_top(reg_view.top),
      .reg_below(reg_view.below),
      .state(ckpt_state)
  );

  // The restored checkpoint's committed lookup meets one choice on its way
  // to the output. Every other source of the top entry is chosen ahead of it.
  logic   ckpt_lookup;
  entry_t ckpt_early;
  entry_t ckpt_entry;

  assign ckpt_lookup = use_rd && rd_view.lookup_pick;
  assign ckpt_early  = use_rd ? rd_view.early : reg_view.out;
  assign ckpt_entry  = ckpt_lookup ? rd_view.lookup : ckpt_early;

  always_comb begin
    ckpt = '0;
    ckpt.top_valid = ras_en && ckpt_entry.valid;
    ckpt.top_lost = ras_en && (use_rd ? rd_view.out_lost : reg_view.out_lost);
    ckpt.top_addr = ckpt_entry.addr;
    ckpt.state = RAS_STATE_W'(ckpt_state);
  end

  // ---------------------------------------------------------------------------
  // TOP WRITE-BACK
  // ---------------------------------------------------------------------------
  // A restore whose top call is in flight but lost its slot to a younger
  // push writes the top entry carried in the checkpoint back into the slot.
  // The call below is not known. As for a pop of a lost top, the link names
  // the call number one lower at the depth below, which has lost its slot
  // while in flight or is the call below itself, and the copy of its return
  // address is marked unknown. The call target is not known either, so the
  // walker and caller ports find no frame in the slot.
  //
  // A restart's checkpoint arrives late, so its top is bypassed in the
  // restore cycle and written back at its end, before the pushes of that
  // cycle. An override's is written back at the end of the override cycle,
  // after a push of the override before it, which it drops. The registered
  // view then finds the top in its slot, and keeps no bypass on its path.
  logic rs_keep;
  logic ovr_keep;
  link_t rs_keep_top;
  link_t rs_keep_link;
  link_t ovr_keep_top;

  // The restored view names a lost top and the link below it in this form
  // already, so the checkpoint's state bits gain no load here.
  assign rs_keep = use_rd && rd_view.top_lost && ckpt_rd.top_valid;
  assign rs_keep_top = rd_view.top;
  assign rs_keep_link = rd_view.below;
  assign ovr_keep_top = link_t'(ovr_ckpt.state[STATE_USED-1:ALLOC_W]);

  always_comb begin
    alloc_t ovr_top;
    alloc_t ovr_age;
    ovr_top = ovr_keep_top.alloc;
    ovr_age = ovr_top - commit_alloc_q;
    ovr_keep = ovr_valid && ovr_ckpt.top_valid && !ovr_age[ALLOC_W-1] &&
        (slot_alloc_q[slot_of(ovr_top)] != ovr_top ||
         (eff_push && slot_of(base.next_alloc) == slot_of(ovr_top)));
  end

  function automatic link_t below_of(link_t top);
    return '{alloc: top.alloc - alloc_t'(1), depth: top.depth - depth_t'(1)};
  endfunction

  // ---------------------------------------------------------------------------
  // FULL STACK
  // ---------------------------------------------------------------------------
  // The BPU holds a pushing P1 block while every slot holds a call in
  // flight, so that no push takes a slot that a live checkpoint still links
  // to. A redirect's target block and the restart's or override's own call
  // are never held. Every other P1 block comes in a cycle whose base is the
  // registered state, so the count is taken from registers alone.
  alloc_t cur_flight;

  assign cur_flight = in_flight(cur_q.next_alloc);
  assign full = 32'(cur_flight) >= SLOTS;

  // ---------------------------------------------------------------------------
  // P1 BLOCK
  // ---------------------------------------------------------------------------
  logic act_take;
  logic act_pop;
  logic act_push;
  link_t act_mid;
  logic [VA_W-1:0] act_mid_addr;
  logic act_mid_valid;
  state_t next_state;
  // Only the link and entry below are used.
  /* verilator lint_off UNUSEDSIGNAL */
  view_t out_view;
  /* verilator lint_on UNUSEDSIGNAL */

  assign act_take = act_valid && !restart.valid;
  assign act_pop  = act_take && (act.op == RAS_POP || act.op == RAS_POP_PUSH);
  assign act_push = act_take && (act.op == RAS_PUSH || act.op == RAS_POP_PUSH);
  wh_ras_view #(
      .CFG(CFG)
  ) u_out_view (
      .top_alloc(out.top.alloc),
      .top_depth(out.top.depth),
      .commit_alloc(commit_alloc_q),
      .push(1'b0),
      .push_base('0),
      .push_off('0),
      .keep_valid(1'b0),
      .keep_addr('0),
      .pop(1'b1),
      .slot_addr(slot_addr_q),
      .slot_link(slot_link_q),
      .slot_lap(slot_lap),
      .slot_below(slot_below_q),
      .below_lost(below_lost),
      .below_live(below_live),
      .held_spec(held_spec),
      .held_above(held_above),
      .held_usable(held_usable),
      .held_value(held_value),
      .top_kept(out_view.top_kept),
      .top_lost(out_view.top_lost),
      .top_link(out_view.top),
      .below_link(out_view.below),
      .entry_valid(out_view.entry.valid),
      .entry_addr(out_view.entry.addr),
      .out_valid(out_view.out.valid),
      .out_addr(out_view.out.addr),
      .out_lost(out_view.out_lost),
      .lookup_pick(out_view.lookup_pick),
      .lookup_valid(out_view.lookup.valid),
      .lookup_addr(out_view.lookup.addr),
      .early_valid(out_view.early.valid),
      .early_addr(out_view.early.addr)
  );

  // The top may be the slot the restart or override pushes in this cycle.
  always_comb begin
    act_mid = out.top;
    act_mid_addr = out_entry.addr;
    act_mid_valid = out_entry.valid;
    if (act_pop) begin
      if (eff_push) begin
        act_mid = eff_mid;
        act_mid_addr = mid_addr;
        act_mid_valid = step.mid_entry.valid;
      end else begin
        act_mid = out_view.below;
        act_mid_addr = out_view.entry.addr;
        act_mid_valid = out_view.entry.valid;
      end
    end
    next_state = out;
    next_state.top = act_mid;
    if (act_push) begin
      next_state.top.alloc  = out.next_alloc;
      next_state.top.depth  = act_mid.depth + depth_t'(1);
      next_state.next_alloc = out.next_alloc + alloc_t'(1);
    end
  end

  assign spec_cursor = cur_q.top.depth - depth_t'(1);

  // ---------------------------------------------------------------------------
  // WALKER PORT
  // ---------------------------------------------------------------------------
  // Frame reads see registers only, so the override and restore paths do not
  // reach them. The restored pointer is taken from the checkpoint as stored,
  // ahead of the clamp to the commit point, to keep it off the restore path.
  wh_ras_walk #(
      .CFG (CFG),
      .HELD_ENTRIES(WALK_ENTRIES)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(walk_rd_valid),
      .rd_frame(walk_rd_frame),
      .commit_alloc(commit_alloc_q),
      .next_alloc(cur_q.next_alloc),
      .slot_addr(slot_addr_q),
      .slot_target(slot_target_q),
      .slot_link(slot_link_q),
      .slot_alloc(slot_alloc_q),
      .slot_whole(slot_whole_q),
      .unsynced(sh_unsynced),
      .held_spec(walk_spec),
      .held_in_window(walk_in_window),
      .held_value(walk_value),
      .held_target(walk_call),
      .rsp_valid(walk_rsp_valid),
      .rsp(walk_rsp)
  );

  assign walk_restore_valid = rs_valid_q || ovr_valid_q;

  // ---------------------------------------------------------------------------
  // CALLER PORT
  // ---------------------------------------------------------------------------
  // The frame on top of a P2 block's checkpoint, answered in its P3 cycle so
  // that the BPU registers it with the block's call report. The frame was
  // pushed before the block left P1, so its slot is written by the read. The
  // port has its own copy of the frame read, which sees registers only and
  // stays off the restore path.
  /* verilator lint_off UNUSEDSIGNAL */
  logic call_rsp_valid;  // checked in the read module
  /* verilator lint_on UNUSEDSIGNAL */

  wh_ras_walk #(
      .CFG (CFG),
      .HELD_ENTRIES(WALK_ENTRIES)
  ) u_call (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(call_rd_valid),
      .rd_frame(call_rd_frame),
      .commit_alloc(commit_alloc_q),
      .next_alloc(cur_q.next_alloc),
      .slot_addr(slot_addr_q),
      .slot_target(slot_target_q),
      .slot_link(slot_link_q),
      .slot_alloc(slot_alloc_q),
      .slot_whole(slot_whole_q),
      .unsynced(sh_unsynced),
      .held_spec(walk_spec),
      .held_in_window(walk_in_window),
      .held_value(walk_value),
      .held_target(walk_call),
      .rsp_valid(call_rsp_valid),
      .rsp(call_rsp)
  );

  always_comb begin
    walk_restore_alloc = RAS_FRAME_ALLOC_W'(ovr_state_q.next_alloc);
    if (rs_valid_q) begin
      walk_restore_alloc = RAS_FRAME_ALLOC_W'(commit_alloc_q);
      if (ckpt_rd_valid) begin
        walk_restore_alloc = RAS_FRAME_ALLOC_W'(ckpt_rd.state[ALLOC_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= '{top: '{alloc: '1, depth: '0}, next_alloc: '0};
      commit_alloc_q <= '0;
      rs_valid_q <= 1'b0;
      rs_commit_q <= 1'b0;
      rs_cfi_q <= CFI_NONE;
      ovr_valid_q <= 1'b0;
      ovr_op_q <= RAS_NONE;
    end else begin
      if (!restart.valid) begin
        cur_q <= next_state;
      end
      if (call_commit && commit_alloc_q != (restart.valid ? cur_q.next_alloc : next_state.next_alloc))
      begin
        commit_alloc_q <= commit_alloc_q + alloc_t'(1);
      end
      rs_valid_q <= restart.valid;
      if (restart.valid) begin
        rs_commit_q <= restart.commit_time;
        rs_cfi_q <= restart.cfi;
      end
      ovr_valid_q <= ovr_valid && !rs_valid_q;
      if (ovr_valid) begin
        ovr_op_q <= ovr_act.op;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (restart.valid) begin
      rs_end_off_q <= (BLOCK_OFF_W + 1)'(restart.off) + (BLOCK_OFF_W + 1)'(restart.len);
      rs_target_q  <= restart.pc[VA_W-1:1];
    end
    if (ovr_valid) begin
      ovr_state_q  <= state_t'(ovr_ckpt.state[STATE_USED-1:0]);
      ovr_addr_q   <= ovr_act.ret_addr;
      ovr_target_q <= ovr_act.target[VA_W-1:1];
    end
  end

  // Slots, written by the restart's write-back, the restart or override
  // push, the P1 push and the override's write-back, younger last. A restore
  // can hand out a call number again, so a push also refreshes the copy in
  // every slot that links to its number.
  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (eff_push && slot_link_q[i].alloc == base.next_alloc) begin
        slot_below_q[i] <= eff_addr;
      end
      if (act_push && slot_link_q[i].alloc == out.next_alloc) begin
        slot_below_q[i] <= act.ret_addr;
      end
    end
    if (rs_keep) begin
      slot_addr_q[slot_of(rs_keep_top.alloc)] <= ckpt_rd.top_addr;
      slot_link_q[slot_of(rs_keep_top.alloc)] <= rs_keep_link;
    end
    if (eff_push) begin
      slot_addr_q[slot_of(base.next_alloc)]   <= eff_addr;
      slot_target_q[slot_of(base.next_alloc)] <= eff_target;
      slot_link_q[slot_of(base.next_alloc)]   <= eff_mid;
      slot_below_q[slot_of(base.next_alloc)]  <= mid_addr;
    end
    if (act_push) begin
      slot_addr_q[slot_of(out.next_alloc)]   <= act.ret_addr;
      slot_target_q[slot_of(out.next_alloc)] <= act.target[VA_W-1:1];
      slot_link_q[slot_of(out.next_alloc)]   <= act_mid;
      slot_below_q[slot_of(out.next_alloc)]  <= act_mid_addr;
    end
    if (ovr_keep) begin
      slot_addr_q[slot_of(ovr_keep_top.alloc)] <= ovr_ckpt.top_addr;
      slot_link_q[slot_of(ovr_keep_top.alloc)] <= below_of(ovr_keep_top);
    end
  end

  // A slot's call number starts one lap behind, so it names no call in
  // flight before the slot is first written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < SLOTS; i++) begin
        slot_alloc_q[i] <= alloc_t'(i) - alloc_t'(SLOTS);
      end
      slot_below_known_q <= '0;
      slot_whole_q <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (eff_push && slot_link_q[i].alloc == base.next_alloc) begin
          slot_below_known_q[i] <= 1'b1;
        end
        if (act_push && slot_link_q[i].alloc == out.next_alloc) begin
          slot_below_known_q[i] <= 1'b1;
        end
      end
      if (rs_keep) begin
        slot_alloc_q[slot_of(rs_keep_top.alloc)] <= rs_keep_top.alloc;
        slot_below_known_q[slot_of(rs_keep_top.alloc)] <= 1'b0;
        slot_whole_q[slot_of(rs_keep_top.alloc)] <= 1'b0;
      end
      if (eff_push) begin
        slot_alloc_q[slot_of(base.next_alloc)] <= base.next_alloc;
        slot_below_known_q[slot_of(base.next_alloc)] <= step.mid_entry.valid;
        slot_whole_q[slot_of(base.next_alloc)] <= 1'b1;
      end
      if (act_push) begin
        slot_alloc_q[slot_of(out.next_alloc)] <= out.next_alloc;
        slot_below_known_q[slot_of(out.next_alloc)] <= act_mid_valid;
        slot_whole_q[slot_of(out.next_alloc)] <= 1'b1;
      end
      if (ovr_keep) begin
        slot_alloc_q[slot_of(ovr_keep_top.alloc)] <= ovr_keep_top.alloc;
        slot_below_known_q[slot_of(ovr_keep_top.alloc)] <= 1'b0;
        slot_whole_q[slot_of(ovr_keep_top.alloc)] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Assertions sample nets, not functions of module variables, which would
  // read the values after the edge.
  initial begin
    assert (STATE_USED <= RAS_STATE_W);
    assert (SLOTS == (1 << SLOT_W));
  end

  logic   base_top_kept;
  depth_t base_link_depth;

  assign base_top_kept   = use_rd ? rd_view.top_kept : reg_view.top_kept;
  assign base_link_depth = slot_link_q[slot_of(base.top.alloc)].depth;

  initial begin
    assert (2 * FLIGHT_MAX + 1 < (1 << (ALLOC_W - 1)));
  end

  // A push takes a slot whose call is not in flight, or the slot of the
  // call exactly one lap older, which is the oldest still holding a slot.
  function automatic logic push_slot_ok(alloc_t next_alloc);
    alloc_t old;
    old = slot_alloc_q[slot_of(next_alloc)];
    return alloc_t'(old - commit_alloc_q) >= alloc_t'(next_alloc - commit_alloc_q) ||
        old == next_alloc - alloc_t'(SLOTS);
  endfunction

  a_act_push_slot :
  assert property (@(posedge clk) disable iff (!rst_n) act_push |-> push_slot_ok(out.next_alloc));

  a_restore_push_slot :
  assert property (@(posedge clk) disable iff (!rst_n) eff_push |-> push_slot_ok(base.next_alloc));

  // The BPU writes no P1 block in an override cycle, and neither a restart
  // nor the cycle after one overrides.
  a_override_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    ovr_valid |-> !act_valid && !restart.valid && !rs_valid_q);

  // The top of every state is live exactly when its age is not negative.
  alloc_t base_flight;
  alloc_t base_age;

  assign base_flight = use_rd ? rd_flight : reg_flight;
  assign base_age = base.top.alloc - commit_alloc_q;

  a_top_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    (base_age < base_flight) == !base_age[ALLOC_W-1]);

  // A pop looks up the committed stack one level under the top.
  a_link_one_below :
  assert property (@(posedge clk) disable iff (!rst_n)
    base_top_kept |-> base_link_depth == base.top.depth - depth_t'(1));

  // Predicted calls name their caller's frame through ras_top_frame, which
  // must read the state as it is packed here.
  wh_ras_frame_t ckpt_frame;

  assign ckpt_frame = ras_top_frame(CFG, ckpt.state);

  a_ckpt_step_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt_state == out);

  // An entry that is not valid may carry another address on the split path.
  a_ckpt_entry_split :
  assert property (@(posedge clk) disable iff (!rst_n)
    ckpt_entry.valid == out_entry.valid && (!out_entry.valid || ckpt_entry.addr == out_entry.addr));

  a_frame_layout :
  assert property (@(posedge clk) disable iff (!rst_n)
    ckpt_frame.alloc == RAS_FRAME_ALLOC_W'(out.top.alloc) &&
        ckpt_frame.depth == RAS_FRAME_DEPTH_W'(out.top.depth) &&
        ckpt_frame.valid == (out.top.depth != '0));

  // A restored top that holds its slot holds the entry its checkpoint carries,
  // which the restore reads instead of the slot.
  a_kept_top_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
    use_rd && rd_view.top_kept && ckpt_rd.top_valid |->
        slot_addr_q[slot_of(rd_base.top.alloc)] == ckpt_rd.top_addr);

  // A restart's write-back links one number and one level under the top.
  a_keep_link :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_keep |-> rs_keep_top == rd_base.top && rs_keep_link == below_of(rd_base.top));

  // A lost top names a call in flight. A committed call is read from the
  // shadow stack, and so is the pop of a lost top that is the oldest call in
  // flight.
  alloc_t out_age;

  assign out_age = out.top.alloc - commit_alloc_q;

  a_lost_top_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ckpt.top_lost |-> !out_age[ALLOC_W-1]);

  // Override write-back
  logic [SLOT_W-1:0] ovr_top_slot;

  assign ovr_top_slot = slot_of(ovr_state_q.top.alloc);

  a_ovr_keep_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    ovr_valid_q && $past(ovr_keep) |->
        slot_alloc_q[ovr_top_slot] == ovr_state_q.top.alloc &&
        slot_addr_q[ovr_top_slot] == $past(ovr_ckpt.top_addr) &&
        slot_link_q[ovr_top_slot] == below_of(ovr_state_q.top) &&
        !slot_below_known_q[ovr_top_slot] && !slot_whole_q[ovr_top_slot]);

  // The top may commit at the edge after the write-back, so the view finds
  // it kept or committed, and a kept top that is not popped reads the entry
  // the checkpoint carried.
  a_ovr_keep_view :
  assert property (@(posedge clk) disable iff (!rst_n)
    ovr_valid_q && $past(ovr_keep) |-> !reg_view.top_lost);

  a_ovr_keep_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    ovr_valid_q && $past(ovr_keep) && reg_view.top_kept && !eff_pop |->
        reg_view.entry.valid && reg_view.entry.addr == $past(ovr_ckpt.top_addr));

  // Calls in flight stay within the blocks that can hold them.
  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cur_flight) <= FLIGHT_MAX);
`endif

endmodule

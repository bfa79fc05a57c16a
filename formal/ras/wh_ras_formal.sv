// Formal harness of the return stack: the live top slot of a watched checkpoint is kept until a redirect's push past a full stack takes it, and restoring the checkpoint gives its top back.
module wh_ras_formal
  import wh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input wh_restart_t restart,
    input logic ras_en,
    input logic act_valid,
    input wh_ras_act_t act,
    input logic ovr_valid,
    input logic ovr_watched,  // the override restores the watched checkpoint
    input wh_ras_ckpt_t ovr_free,
    input wh_ras_act_t ovr_act,
    input logic ckpt_rd_valid,
    input logic rd_watched,
    input wh_ras_ckpt_t rd_free,
    input logic train_valid,
    input wh_train_t train,
    input logic watch_now,
    input logic walk_rd_valid,
    input wh_ras_frame_t walk_rd_frame,
    input logic [RAS_FRAME_ALLOC_W-1:0] frame_num,  // call number whose frames are watched
    input logic [RAS_FRAME_ALLOC_W-1:0] key_in  // call number of the watched checkpoint's top
);

  function automatic wh_cfg_t formal_cfg();
    wh_cfg_t c;
    c = WH_CFG_SMALL;
    c.ras_entries = 4;
    c.shadow_entries = 8;
    c.ftq_entries = 4;
    return c;
  endfunction

  localparam wh_cfg_t CFG = formal_cfg();
  localparam int unsigned SLOTS = CFG.ras_entries;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ALLOC_W = SLOT_W + 3;
  localparam int unsigned DEPTH_W = $clog2(CFG.shadow_entries) + 2;
  localparam int unsigned LINK_W = ALLOC_W + DEPTH_W;
  localparam int unsigned FLIGHT_MAX = CFG.ftq_entries + 3;  // FTQ and training path

  typedef logic [ALLOC_W-1:0] alloc_t;

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  wh_ras_ckpt_t ovr_ckpt;
  wh_ras_ckpt_t ckpt_rd;
  wh_ras_ckpt_t ckpt;
  logic full;
  logic train_ready;
  wh_err_t err;
  logic ev_mismatch;
  logic walk_valid;
  logic walk_rsp_valid;
  wh_ras_frame_rsp_t walk_rsp;
  wh_ras_frame_rsp_t call_rsp;

  // Frame reads are left out of the main run, which does not finish at its
  // depth with them, and have a run of their own.
`ifdef FORMAL_WALK
  assign walk_valid = walk_rd_valid;
`else
  assign walk_valid = 1'b0;
`endif
  /* verilator lint_off UNUSEDSIGNAL */
  logic walk_restore_valid;
  logic [RAS_FRAME_ALLOC_W-1:0] walk_restore_alloc;
  /* verilator lint_on UNUSEDSIGNAL */

  wh_ras #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .ras_en(ras_en),
      .act_valid(act_valid),
      .act(act),
      .ovr_valid(ovr_valid),
      .ovr_ckpt(ovr_ckpt),
      .ovr_act(ovr_act),
      .ckpt_rd_valid(ckpt_rd_valid),
      .ckpt_rd(ckpt_rd),
      .ckpt(ckpt),
      .full(full),
      .train_valid(train_valid),
      .train_ready(train_ready),
      .train(train),
      .walk_rd_valid(walk_valid),
      .walk_rd_frame(walk_rd_frame),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .walk_restore_valid(walk_restore_valid),
      .walk_restore_alloc(walk_restore_alloc),
      .call_rd_valid(walk_valid),
      .call_rd_frame(walk_rd_frame),
      .call_rsp(call_rsp),
      .err(err),
      .ev_mismatch(ev_mismatch)
  );

  // ---------------------------------------------------------------------------
  // WATCHED CHECKPOINT
  // ---------------------------------------------------------------------------
  logic watching;
  logic watch_settled;  // the slot write of the capture cycle is done
  wh_ras_ckpt_t watch;
  alloc_t watch_top;
  alloc_t watch_next;
  logic watch_live;  // its top named a call in a slot at capture
  logic watch_committed;  // that call has committed since
  logic watch_lost;  // a younger push has taken its slot
  logic [VA_W-1:0] watch_link_addr;
  logic [LINK_W-1:0] watch_link;
  alloc_t commit_alloc;
  alloc_t cur_next;

  assign commit_alloc = u_dut.commit_alloc_q;
  assign cur_next = u_dut.cur_q.next_alloc;
  assign ovr_ckpt = ovr_watched ? watch : ovr_free;
  assign ckpt_rd = rd_watched ? watch : rd_free;

  function automatic alloc_t in_flight(alloc_t next_alloc);
    return next_alloc - commit_alloc;
  endfunction

  function automatic alloc_t top_of(wh_ras_ckpt_t c);
    return c.state[LINK_W+ALLOC_W-1:LINK_W];
  endfunction

  function automatic alloc_t next_of(wh_ras_ckpt_t c);
    return c.state[ALLOC_W-1:0];
  endfunction

  // The top of a state is a call in flight or one behind the commit point,
  // by no more than the calls a live checkpoint spans and the call just
  // behind the commit point that a committed top is named by.
  function automatic logic top_legal(wh_ras_ckpt_t c);
    alloc_t age;
    age = top_of(c) - commit_alloc;
    return age < in_flight(next_of(c)) ||
        (age[ALLOC_W-1] && 32'(alloc_t'(-age)) <= FLIGHT_MAX + 1);
  endfunction

  function automatic logic pushes(wh_ras_op_e op);
    return op == RAS_PUSH || op == RAS_POP_PUSH;
  endfunction

  logic capture;

  // The BPU keeps no checkpoint of an override cycle, whose output still
  // shows the stack before the override.
  assign capture = watch_now && !watching && rst_n && !restart.valid && !ovr_valid;

  // A push takes the slot of the watched top under another number.
  logic   act_takes;
  logic   eff_takes;
  logic   take_watched;
  alloc_t watched_top;

  assign watched_top = watching ? watch_top : top_of(ckpt);
  assign act_takes = u_dut.act_push && u_dut.out.next_alloc[SLOT_W-1:0] == watched_top[SLOT_W-1:0] &&
      u_dut.out.next_alloc != watched_top;
  assign eff_takes = u_dut.eff_push && u_dut.base.next_alloc[SLOT_W-1:0] == watched_top[SLOT_W-1:0] &&
      u_dut.base.next_alloc != watched_top;
  assign take_watched = (watching || capture) && (act_takes || eff_takes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watch_settled <= 1'b0;
      watch_committed <= 1'b0;
      watch_live <= 1'b0;
      watch_lost <= 1'b0;
    end else begin
      if (take_watched) begin
        watch_lost <= 1'b1;
      end
      if (capture) begin
        watching <= 1'b1;
        watch <= ckpt;
        watch_top <= top_of(ckpt);
        watch_next <= next_of(ckpt);
        watch_live <= ckpt.top_valid && (top_of(ckpt) - commit_alloc) < in_flight(next_of(ckpt));
      end
      if (watching && !watch_settled) begin
        watch_settled <= 1'b1;
        watch_link_addr <= u_dut.slot_addr_q[watch_top[SLOT_W-1:0]];
        watch_link <= u_dut.slot_link_q[watch_top[SLOT_W-1:0]];
      end
      if ((watching || capture) && u_dut.call_commit &&
          commit_alloc == (watching ? watch_top : top_of(ckpt)) &&
          in_flight(u_dut.restart.valid ? cur_next : u_dut.next_state.next_alloc) != '0) begin
        watch_committed <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  alloc_t ovr_in_flight;
  alloc_t rd_in_flight;
  alloc_t watch_in_flight;
  alloc_t cur_in_flight;
  alloc_t out_in_flight;
  alloc_t base_in_flight;

  assign out_in_flight = u_dut.out.next_alloc - commit_alloc;
  assign base_in_flight = u_dut.base.next_alloc - commit_alloc;
  assign ovr_in_flight = next_of(ovr_ckpt) - commit_alloc;
  assign rd_in_flight = next_of(ckpt_rd) - commit_alloc;
  assign watch_in_flight = watch_next - commit_alloc;
  assign cur_in_flight = cur_next - commit_alloc;

  always_comb if (init) assume (!rst_n);

  // Addresses are only data to these properties, so a few low bits of each
  // are enough and keep the proof small.
  localparam int unsigned ADDR_FREE = 4;

  always_comb begin
    assume (act.ret_addr[VA_W-1:ADDR_FREE] == '0);
    assume (ovr_act.ret_addr[VA_W-1:ADDR_FREE] == '0);
    assume (act.target[VA_W-1:ADDR_FREE] == '0);
    assume (ovr_act.target[VA_W-1:ADDR_FREE] == '0);
    assume (restart.pc[VA_W-1:ADDR_FREE] == '0);
    assume (rd_free.start[VA_W-1:ADDR_FREE] == '0);
    assume (train.start[VA_W-1:ADDR_FREE] == '0);
    assume (train.mis_target[VA_W-1:ADDR_FREE] == '0);
    assume (train.pred.target[VA_W-1:ADDR_FREE] == '0);
  end
  always_comb assume (ras_en);

  // An override comes alone, never with a P1 block, a restart or in the
  // cycle after a restart.
  always_comb assume (!ovr_valid || (!act_valid && !restart.valid && !u_dut.rs_valid_q));

  // Calls in flight are held by blocks of the FTQ and the training path.
  always_comb assume (!(act_valid && pushes(act.op)) || 32'(out_in_flight) < FLIGHT_MAX);

  // The BPU holds a pushing P1 block while the stack is full, unless it is
  // the first block after a restart or override.
  logic target_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_q <= 1'b1;
    end else if (restart.valid || ovr_valid) begin
      target_q <= 1'b1;
    end else if (act_valid) begin
      target_q <= 1'b0;
    end
  end

  always_comb assume (!(act_valid && pushes(act.op) && full) || target_q);

  // A state the stack made pushed every number below its next one in
  // order, so a live call a lap behind that number has lost its slot, and so
  // has every live call older than a lost one.
  function automatic logic chain_legal(alloc_t top, alloc_t next);
    alloc_t top_age;
    alloc_t next_age;
    logic ok;
    top_age = top - commit_alloc;
    next_age = in_flight(next);
    ok = 1'b1;
    for (int i = 0; i < FLIGHT_MAX; i++) begin
      alloc_t a;
      logic lost;
      a = commit_alloc + alloc_t'(i);
      lost = u_dut.slot_alloc_q[a[SLOT_W-1:0]] != a;
      if (alloc_t'(i) < next_age && 32'(i) + SLOTS < 32'(next_age) && !lost) ok = 1'b0;
      if (top_age < next_age && u_dut.slot_alloc_q[top[SLOT_W-1:0]] != top &&
          alloc_t'(i) < top_age && !lost) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Return address of the last push under the watched call's number, a
  // free constant. Pushed addresses fit ADDR_TRACK bits under the address
  // assumptions.
  localparam int unsigned ADDR_TRACK = 8;

  alloc_t key_num;
  alloc_t key_num_q;
  logic key_valid;
  logic [ADDR_TRACK-1:0] key_addr;

  assign key_num = key_in[ALLOC_W-1:0];

  always_comb if (!init) assume (key_num == key_num_q);
  always_comb assume (!capture || top_of(ckpt) == key_num);

  // A restart without a checkpoint pushes from registers that only an
  // override has written, so their first value is bounded here too.
  always_comb assume (!u_dut.eff_push || u_dut.eff_addr[VA_W-1:ADDR_TRACK] == '0);

  always_ff @(posedge clk) begin
    key_num_q <= key_num;
    if (!rst_n) begin
      key_valid <= 1'b0;
    end else if (u_dut.act_push && u_dut.out.next_alloc == key_num) begin
      key_valid <= 1'b1;
      key_addr  <= act.ret_addr[ADDR_TRACK-1:0];
    end else if (u_dut.eff_push && u_dut.base.next_alloc == key_num) begin
      key_valid <= 1'b1;
      key_addr  <= u_dut.eff_addr[ADDR_TRACK-1:0];
    end
  end

  // A checkpoint carries a top entry only when its live top held its slot
  // when the checkpoint was taken. A push that took the slot since came after
  // the checkpoint's own calls, and the entry is the top's own push, since no
  // later push reused its number while the checkpoint lives.
  function automatic logic top_fresh(logic top_valid, logic [VA_W-1:0] top_addr, alloc_t top,
                                     alloc_t next);
    alloc_t holder;
    alloc_t holder_age;
    holder = u_dut.slot_alloc_q[top[SLOT_W-1:0]];
    holder_age = holder - commit_alloc;
    return !top_valid || !((top - commit_alloc) < in_flight(next)) ||
        ((holder == top || (!holder_age[ALLOC_W-1] && holder_age >= in_flight(next))) &&
         (top != key_num || (key_valid && top_addr == VA_W'(key_addr))));
  endfunction

  // An override is applied in the cycle after it, and a restore at once.
  logic ovr_watched_q;

  always_ff @(posedge clk) ovr_watched_q <= ovr_watched;

  always_comb
    assume (!(u_dut.ovr_valid_q && !ovr_watched_q) ||
            chain_legal(u_dut.ovr_state_q.top.alloc, u_dut.ovr_state_q.next_alloc));
  always_comb
    assume (!(ckpt_rd_valid && !rd_watched) || chain_legal(top_of(rd_free), next_of(rd_free)));
  always_comb
    assume (!(ovr_valid && !ovr_watched) ||
            top_fresh(ovr_free.top_valid, ovr_free.top_addr, top_of(ovr_free), next_of(ovr_free)));
  always_comb
    assume (!(ckpt_rd_valid && !rd_watched) ||
            top_fresh(rd_free.top_valid, rd_free.top_addr, top_of(rd_free), next_of(rd_free)));

  // Restored checkpoints are legal, and while the watch lasts none is older
  // than the watched one, whose block would then be flushed.
  always_comb
    assume (!ovr_valid || 32'(ovr_in_flight) + 32'(pushes(ovr_act.op)) <= FLIGHT_MAX);

  // An override in the cycle after another names the same block or an older
  // one, because the first dropped every younger block.
  always_comb
    assume (!(ovr_valid && u_dut.ovr_valid_q) ||
            ovr_in_flight <= alloc_t'(u_dut.ovr_state_q.next_alloc - commit_alloc));
  always_comb assume (!ovr_valid || top_legal(ovr_ckpt));
  always_comb assume (!ckpt_rd_valid || top_legal(ckpt_rd));
  always_comb assume (!(ovr_valid && watching) || ovr_in_flight >= watch_in_flight);
  always_comb assume (!ovr_watched || watching);
  always_comb assume (!ckpt_rd_valid || 32'(rd_in_flight) < FLIGHT_MAX);
  always_comb assume (!(ckpt_rd_valid && watching) || rd_in_flight >= watch_in_flight);
  always_comb assume (!rd_watched || watching);
  always_comb assume (!(u_dut.rs_valid_q && watching) || ckpt_rd_valid);

  // Calls older than the watch point commit first.
  always_comb assume (!watching || cur_in_flight >= watch_in_flight || watch_committed);

  // ---------------------------------------------------------------------------
  // WATCHED CALL NUMBER
  // ---------------------------------------------------------------------------
  // The last return address and call target pushed under one call number,
  // from the push requests. A live frame that the walker port finds under
  // that number must give exactly these, whatever other calls took or left
  // the slot. A restart's call takes the restart address as its target.
  logic num_valid;
  logic [VA_W-1:0] num_addr;
  logic [VA_W-1:0] num_target;
  logic [VA_W-1:0] restart_pc_q;
  logic [VA_W-1:0] ovr_target_q;
  logic [ALLOC_W-1:0] num;
  logic [ALLOC_W-1:0] eff_num;
  logic [ALLOC_W-1:0] act_num;

  assign num = frame_num[ALLOC_W-1:0];
  assign eff_num = u_dut.base.next_alloc;
  assign act_num = u_dut.out.next_alloc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      num_valid <= 1'b0;
    end else if (u_dut.act_push && act_num == num) begin
      num_valid  <= 1'b1;
      num_addr   <= act.ret_addr;
      num_target <= act.target;
    end else if (u_dut.eff_push && eff_num == num) begin
      num_valid  <= 1'b1;
      num_addr   <= u_dut.eff_addr;
      num_target <= u_dut.rs_valid_q ? restart_pc_q : ovr_target_q;
    end
  end

  always_ff @(posedge clk) begin
    if (restart.valid) restart_pc_q <= restart.pc;
    if (ovr_valid) ovr_target_q <= ovr_act.target;
  end

  logic [RAS_FRAME_ALLOC_W-1:0] frame_num_q;

  always_ff @(posedge clk) frame_num_q <= frame_num;

  always_comb assume (frame_num[RAS_FRAME_ALLOC_W-1:ALLOC_W] == '0);
  always_comb if (!init) assume (frame_num == frame_num_q);

  // The request as the answer sees it
  logic req_q;
  logic req_num_q;
  logic req_live_q;
  logic req_committed_q;
  logic req_unsynced_q;
  logic num_valid_q;
  logic [VA_W-1:0] num_addr_q;
  logic [VA_W-1:0] num_target_q;
  logic [ALLOC_W-1:0] req_age;

  assign req_age = walk_rd_frame.alloc[ALLOC_W-1:0] - commit_alloc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= walk_valid;
    end
    req_num_q <= walk_rd_frame.alloc[ALLOC_W-1:0] == num;
    req_live_q <= req_age < in_flight(cur_next);
    req_committed_q <= req_age[ALLOC_W-1];
    req_unsynced_q <= u_dut.sh_unsynced;
    num_valid_q <= num_valid;
    num_addr_q <= num_addr;
    num_target_q <= num_target;
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !init) begin
      ap_walk_answer :
      assert (walk_rsp_valid == req_q);
      if (walk_rsp_valid && walk_rsp.found && req_live_q && req_num_q) begin
        ap_walk_live_frame :
        assert (num_valid_q && walk_rsp.ret_addr == num_addr_q &&
                walk_rsp.target == {num_target_q[VA_W-1:1], 1'b0});
      end
      if (walk_rsp_valid) begin
        ap_caller_port_same : assert (call_rsp == walk_rsp);
      end
      if (walk_rsp_valid && req_committed_q && req_unsynced_q) begin
        ap_walk_unsynced :
        assert (!walk_rsp.found);
      end
    end
  end

  // An override shows in the cycle after it.
  logic ovr_restore_q;
  logic restore_watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ovr_restore_q <= 1'b0;
    end else begin
      ovr_restore_q <= ovr_valid && ovr_watched && ovr_act.op == RAS_NONE;
    end
  end

  assign restore_watch = ovr_restore_q ||
      (u_dut.rs_valid_q && ckpt_rd_valid && rd_watched && u_dut.rs_commit_q);

  always_comb begin
    if (rst_n && !init && watching && watch_settled && watch_live && !watch_committed &&
        !watch_lost) begin
      ap_slot_kept :
      assert (u_dut.slot_addr_q[watch_top[SLOT_W-1:0]] == watch_link_addr &&
              u_dut.slot_link_q[watch_top[SLOT_W-1:0]] == watch_link &&
              u_dut.slot_alloc_q[watch_top[SLOT_W-1:0]] == watch_top);
      ap_slot_is_top :
      assert (watch_link_addr == watch.top_addr);
    end
    // The slot holds the watched call's own address whenever it names that
    // call, whether kept or written back by a restore.
    if (rst_n && !init && watching && watch_live && !watch_committed &&
        u_dut.slot_alloc_q[watch_top[SLOT_W-1:0]] == watch_top) begin
      ap_slot_exact :
      assert (u_dut.slot_addr_q[watch_top[SLOT_W-1:0]] == watch.top_addr);
    end
    // A restore gives the top back, whatever took its slot.
    if (rst_n && !init && watching && watch_settled && watch_live && !watch_committed &&
        restore_watch) begin
      ap_restore_top :
      assert (ckpt.top_valid && !ckpt.top_lost && ckpt.top_addr == watch.top_addr);
    end
  end

  // Only a redirect's own call or its target block takes the slot of a live
  // watched top, and only while every slot holds a call in flight.
  always_comb begin
    if (rst_n && !init && (watching || capture) && (watching ? watch_live && !watch_committed :
        ckpt.top_valid && (top_of(ckpt) - commit_alloc) < in_flight(next_of(ckpt)))) begin
      if (act_takes) begin
        ap_take_by_target :
        assert (target_q && 32'(out_in_flight) >= SLOTS);
      end
      if (eff_takes) begin
        ap_take_by_redirect :
        assert (32'(base_in_flight) >= SLOTS);
      end
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      cp_restore_live :
      cover (watching && watch_settled && watch_live && !watch_committed && restore_watch &&
             in_flight(cur_next) > in_flight(watch_next));
      cp_push_past_full :
      cover (u_dut.act_push && 32'(out_in_flight) >= SLOTS && watching && watch_live);
      cp_restore_lost :
      cover (watching && watch_live && !watch_committed && watch_lost && restore_watch);
      cp_restore_after_full :
      cover (watching && watch_settled && watch_live && !watch_committed && !watch_lost &&
             restore_watch && 32'(in_flight(cur_next)) >= SLOTS);
    end
  end

endmodule

// Top level of the front-end testbench.
`ifndef WH_GATE_LEVEL
`include "wh_tb_cgp_monitor.sv"
`endif

module wh_tb_top;
  timeunit 1ns; timeprecision 1ps;
  import wh_pkg::*;
  import wh_tb_pkg::*;

`ifdef WH_BUILD_SMALL
  localparam wh_cfg_t CFG = WH_CFG_SMALL;
`else
  localparam wh_cfg_t CFG = WH_CFG_LARGE;
`endif
  localparam int unsigned DELIVER_W = CFG.deliver_w;
  localparam int unsigned HALF_PERIOD = 5;

  // DUT PORTS
  logic clk;
  logic rst_n;
  logic [XLEN-1:0] boot_pc;
  wh_apb_req_t apb_req;
  wh_apb_rsp_t apb_rsp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  wh_axi_ar_t m_axi_ar;
  logic m_axi_rvalid;
  logic m_axi_rready;
  wh_axi_r_t m_axi_r;
  logic [DELIVER_W-1:0] deliver_valid;
  wh_uop_t deliver_uop[DELIVER_W];
`ifdef WH_GATE_LEVEL
  // The netlist carries the delivery lanes as one vector, lane 0 at the top.
  logic [DELIVER_W*$bits(wh_uop_t)-1:0] deliver_lanes;

  always_comb begin
    for (int unsigned slot = 0; slot < DELIVER_W; slot++) begin
      deliver_uop[slot] = deliver_lanes[(DELIVER_W-1-slot)*$bits(wh_uop_t)+:$bits(wh_uop_t)];
    end
  end
`endif
  logic deliver_ready;
  logic redirect_valid;
  wh_redirect_t redirect;
  logic commit_valid;
  wh_commit_t commit;
  logic walk_req_valid;
  logic walk_req_ready;
  wh_walk_req_t walk_req;
  logic walk_rsp_valid;
  wh_walk_rsp_t walk_rsp;
  logic err_irq;

`ifdef WH_GATE_LEVEL
  wh_ifu u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .boot_pc(boot_pc),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_ar(m_axi_ar),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_r(m_axi_r),
      .deliver_valid(deliver_valid),
      .deliver_uop(deliver_lanes),
      .deliver_ready(deliver_ready),
      .redirect_valid(redirect_valid),
      .redirect(redirect),
      .commit_valid(commit_valid),
      .commit(commit),
      .walk_req_valid(walk_req_valid),
      .walk_req_ready(walk_req_ready),
      .walk_req(walk_req),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .err_irq(err_irq)
  );
`else
  wh_ifu #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .boot_pc(boot_pc),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_ar(m_axi_ar),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_r(m_axi_r),
      .deliver_valid(deliver_valid),
      .deliver_uop(deliver_uop),
      .deliver_ready(deliver_ready),
      .redirect_valid(redirect_valid),
      .redirect(redirect),
      .commit_valid(commit_valid),
      .commit(commit),
      .walk_req_valid(walk_req_valid),
      .walk_req_ready(walk_req_ready),
      .walk_req(walk_req),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .err_irq(err_irq)
  );
`endif

  // RAM FLIPS
  // Instance paths of every RAM wrapper, for parity injection. A netlist has
  // no wrappers to reach, so a flip test fails on it.
`ifdef WH_GATE_LEVEL
  localparam int unsigned RAM_COUNT = 0;

  task automatic ram_flip(int unsigned which, int unsigned row, int unsigned bit_index);
  endtask

  function automatic string ram_path(int unsigned which);
    return "";
  endfunction

  function automatic bit ram_chosen(int unsigned which);
    return 1'b0;
  endfunction
`else
  `include "wh_tb_ram_list.svh"
`endif

  // MODELS
  wh_tb_env env;
  longint unsigned cycle;
  int unsigned sync_count;
  longint unsigned port_cycle;  // cycles since rst_n rose, numbered as the interface does
  bit closing;
  longint unsigned close_deadline;
  event data_flip;
  int unsigned data_flip_bit;
  int unsigned data_flip_group;  // parity group of the next flip, in turn
  bit rst_next;
  bit poke_next;
  int unsigned resets_left;
  longint unsigned reset_at;
  longint unsigned release_at;
  longint unsigned flips;
  bit flipped_rams[int unsigned];  // RAMs that took a flip, with +flip_all_rams
  int unsigned next_ram;  // RAM of the next flip, with +flip_in_turn
  bit finishing;
  bit early_commit_sent;  // the commit of +early_commit_cycle, once after the first reset

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // The reset is asserted by an edge shortly after time zero, so that flops
  // of a random initial state see it before the first clock edge.
  initial begin
    rst_n = 1'b1;
    rst_next = 1'b0;
    poke_next = 1'b0;
    boot_pc = '0;
    apb_req = '0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_r = '0;
    deliver_ready = 1'b0;
    redirect_valid = 1'b0;
    redirect = '0;
    commit_valid = 1'b0;
    commit = '0;
    walk_req_ready = 1'b0;
    walk_rsp_valid = 1'b0;
    walk_rsp = '0;
    cycle = 0;
    sync_count = 0;
    port_cycle = 0;
    closing = 1'b0;
    finishing = 1'b0;
    early_commit_sent = 1'b0;
    env = new();
    if (!env.build(CFG)) finish_test();
    boot_pc = env.backend.boot_pc();
    env.backend.prepare_passes(env.apb);
    if ((env.options.flip_pm != 0 || env.options.data_flip_period != 0) && RAM_COUNT == 0)
      env.fail("no RAM instances to flip");
    resets_left = env.options.resets;
    release_at = 64'(env.random.between(3, 12));
    // A random start state may leave the reset synchronizer's output low, so
    // the reset edge below would reach no flop behind it and they would hold
    // random values until the first clock. Real flops follow the reset level
    // at once; starting the synchronizer released gives the same effect. It
    // is set after time zero, where the random start state is written.
    // A netlist starts from X instead, which the reset edge clears.
    reset_at = 0;
`ifndef WH_GATE_LEVEL
    #0.5 u_dut.u_reset_sync.stage = 2'b11;
    #0.5 rst_n = 1'b0;
`else
    #1 rst_n = 1'b0;
`endif
  end

  // Every model samples the ports in the middle of the cycle, when they have
  // settled, and its outputs for the next cycle are driven just after the
  // rising edge.
  always @(negedge clk) begin
    bit in_reset;
    bit [MAX_DELIVER_W-1:0] valid;
    wh_uop_t uops[MAX_DELIVER_W];
    wh_tb_port_events_t events;
    if (env != null && env.backend != null && !finishing) begin
      cycle++;
      in_reset = !rst_n || sync_count < 3;
      valid = '0;
      for (int unsigned slot = 0; slot < MAX_DELIVER_W; slot++) uops[slot] = '0;
      for (int unsigned slot = 0; slot < DELIVER_W; slot++) begin
        valid[slot] = deliver_valid[slot];
        uops[slot]  = deliver_uop[slot];
      end
      env.axi.step(cycle, in_reset, m_axi_arvalid, m_axi_ar, m_axi_rready);
      check_arprot();
      env.walker.step(cycle, in_reset, walk_req_valid, walk_req);
      events.err_irq = err_irq;
      events.mispredict = redirect_valid && redirect.cause == RD_MISPREDICT;
      events.fence_i = redirect_valid && redirect.cause == RD_FENCE_I;
      events.uops = 0;
      if (deliver_valid[0] && deliver_ready && !redirect_valid) events.uops = $countones(valid);
      events.position = env.backend.commit_position;
      events.positions = env.backend.stream.size();
      env.apb.step(cycle, rst_n, port_cycle, apb_rsp, events);
      env.check.observe_apb(rst_n, apb_req, apb_rsp);
      env.backend.step(in_reset, valid, uops, DELIVER_W);
      schedule_reset();
      if (poke_next) poke();
      if (!in_reset && env.options.flip_pm != 0 && RAM_COUNT != 0 && env.random.per_mille(
              env.options.flip_pm
          )) begin
        if (env.options.flip_all_rams) begin
          // A declaration's initial value here would be static and taken at
          // time zero, so the RAM is chosen by a statement.
          int unsigned which;
          if (!env.options.flip_in_turn) begin
            which = env.random.below(RAM_COUNT);
          end else begin
            // From a random first RAM on, every RAM takes a flip in each
            // RAM_COUNT flips. Two flips can then meet in one tag row and keep
            // its parity good.
            if (flips == 0) next_ram = env.random.below(RAM_COUNT);
            which = next_ram;
            next_ram = (next_ram + 1) % RAM_COUNT;
          end
          ram_flip(which, env.random.next(), env.random.next());
          if (ram_chosen(which)) flipped_rams[which] = 1'b1;
        end else begin
          ram_flip(env.random.below(RAM_COUNT), env.random.next(), env.random.next());
        end
        env.apb.check.note_flip(4'b1110, cycle);
        flips++;
        wh_tb_pkg::ram_flips++;
      end
      if (!in_reset && env.options.data_flip_period != 0
          && cycle % env.options.data_flip_period == 0) begin
        // Each flip takes the next 32-bit parity group in turn, so a line
        // left unread across several flips never holds two flipped bits in
        // one group, which a single parity bit cannot see.
        data_flip_bit = data_flip_group * 32 + env.random.below(32);
        data_flip_group = (data_flip_group + 1) % (LINE_BYTES * 4 / 32);
        ->data_flip;
        env.apb.check.note_flip(4'b0100, cycle);
        flips++;
        wh_tb_pkg::ram_flips++;
      end

      // The program is done; the register reads at the end follow, unless
      // it runs again after a reset with other settings.
      if (env.backend.done && !closing && rst_next && env.backend.next_pass(env.apb)) begin
        rst_next = 1'b0;
        release_at = cycle + 1 +
            64'(env.random.between(env.options.reset_hold_min, env.options.reset_hold_max));
        $display("reset: asserted in cycle %0d for the second run", cycle + 1);
        env.restart();
      end else if (env.backend.done && !closing) begin
        closing = 1'b1;
        close_deadline = cycle + env.options.apb_close_wait + 20000;
        env.apb.close();
      end
      if ((closing && env.apb.closed) || env.errors() > env.options.error_limit
          || cycle >= env.options.max_cycles) begin
        finish_test();
      end else if (closing && cycle >= close_deadline) begin
        env.fail_as("progress", "the closing register reads did not finish");
        finish_test();
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) sync_count = 0;
    else if (sync_count < 3) sync_count++;
    if (!rst_n) port_cycle = 0;
    else port_cycle++;
    #1;
    if (env != null && env.backend != null && !finishing) begin
      m_axi_arready = env.axi.arready;
      m_axi_rvalid = env.axi.rvalid;
      m_axi_r = env.axi.r;
      walk_req_ready = env.walker.req_ready;
      walk_rsp_valid = env.walker.rsp_valid;
      walk_rsp = env.walker.rsp;
      apb_req = env.apb.req;
      deliver_ready = env.backend.deliver_ready;
      redirect_valid = env.backend.redirect_valid;
      redirect = env.backend.redirect;
      commit_valid = env.backend.commit_valid;
      commit = env.backend.commit;
      if (env.options.early_commit_cycle != 0 && !early_commit_sent && rst_n
          && port_cycle == 64'(env.options.early_commit_cycle)) begin
        early_commit_sent = 1'b1;
        commit_valid = 1'b1;
        commit = '0;
        commit.ftq_ptr = wh_ftq_ptr_t'(env.options.early_commit_ptr);
      end
      if (rst_next != rst_n) begin
        if (!rst_next) #(env.random.between(0, 2));
        rst_n = rst_next;
      end
    end
  end

  // I-CACHE DATA FLIPS
  // One bit of every row of every data RAM, so that the next hit on any
  // line cached before finds a parity error.
`ifndef WH_GATE_LEVEL
  for (genvar way = 0; way < CFG.ic_ways; way++) begin : g_data_flip
    always @(data_flip) begin
      for (int unsigned row = 0; row < CFG.ic_sets; row++) begin
        u_dut.u_icache.u_data.g_way[way].u_lo.flip(row, data_flip_bit);
        u_dut.u_icache.u_data.g_way[way].u_hi.flip(row, data_flip_bit);
      end
    end
  end
`endif

  // RESET IN TRAFFIC
  function automatic void schedule_reset();
    poke_next = 1'b0;
    if (!rst_next) begin
      if (cycle + 1 >= release_at) begin
        rst_next  = 1'b1;
        poke_next = env.options.reset_poke;
        if (resets_left != 0) begin
          resets_left--;
          reset_at = cycle + 1 +
              64'(env.random.between(env.options.reset_after_min, env.options.reset_after_max));
        end else begin
          reset_at = 0;
        end
      end
    end else if (reset_at != 0 && cycle + 1 >= reset_at && !env.backend.done) begin
      rst_next = 1'b0;
      release_at = cycle + 1 +
          64'(env.random.between(env.options.reset_hold_min, env.options.reset_hold_max));
      $display("reset: asserted in cycle %0d until cycle %0d", cycle + 1, release_at);
      env.restart();
    end
  endfunction

  // Traffic in the first cycle after rst_n rises. The block is still in
  // reset then and must ignore all of it.
  function automatic void poke();
    env.backend.poke();
    env.apb.poke();
    env.axi.arready = 1'b1;
    env.walker.req_ready = 1'b1;
    env.walker.rsp_valid = 1'b1;
    env.walker.rsp = wh_walk_rsp_t'({4{env.random.next()}});
  endfunction

  function automatic void check_all_rams_flipped();
    int unsigned chosen = 0;
    for (int unsigned which = 0; which < RAM_COUNT; which++) begin
      if (!ram_chosen(which)) continue;
      chosen++;
      if (!flipped_rams.exists(which)) begin
        env.fail_as("case", $sformatf("no bit flip reached %s", ram_path(which)));
      end
    end
    $display("measure: rams_flipped %0d", flipped_rams.num());
    $display("measure: rams_flippable %0d", chosen);
  endfunction

  // Fills for the stub page are made in M-mode, the program's in its own mode.
  function automatic void check_arprot();
    bit privileged;
    if (!m_axi_arvalid || !m_axi_arready || !rst_n) return;
    privileged = env.options.priv != PRIV_U
                 || m_axi_ar.addr[PA_W-1:PAGE_OFF_W] == env.options.trap_stub_pc[PA_W-1:PAGE_OFF_W];
    if (m_axi_ar.prot[0] != privileged) begin
      env.fail_as(
          "port", $sformatf(
          "ARPROT %b for %h, expected privileged=%0d", m_axi_ar.prot, m_axi_ar.addr, privileged));
    end
  endfunction

  task automatic finish_test();
    int unsigned errors;
    finishing = 1'b1;
    env.backend.report();
    $display("measure: axi_requests %0d", env.axi.requests);
    $display("measure: axi_error_beats %0d", env.axi.error_beats);
    $display("measure: walks %0d", env.walker.walks);
    env.apb.report();
`ifndef WH_GATE_LEVEL
    u_cgp_monitor.report();
`endif
    $display("measure: ram_flips %0d", flips);
    if (env.options.flip_all_rams) check_all_rams_flipped();
    $display("checker: %s", env.check.reference.summary());
    env.check.finish(env.apb.check);
    errors = env.errors();
    if (!env.backend.done && errors == 0) begin
      env.fail_as("progress", $sformatf(
                  "stopped after %0d cycles at stream position %0d of %0d",
                  cycle,
                  env.backend.commit_position,
                  env.backend.stream.size()
                  ));
      errors = env.errors();
    end else if (!env.backend.done) begin
      $display(
          "note: the run stopped on its errors in cycle %0d, at stream position %0d of %0d",
          cycle, env.backend.commit_position, env.backend.stream.size());
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  // RETURN COVER POINTS
  // a return delivered predicted taken, a return that mispredicted, and a
  // refetch sent with a commit in the same cycle
  function automatic bit return_delivered();
    for (int unsigned slot = 0; slot < DELIVER_W; slot++) begin
      if (deliver_valid[slot] && deliver_uop[slot].cfi == CFI_RET && deliver_uop[slot].pred_taken)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  cover property (@(posedge clk) disable iff (!rst_n) deliver_ready && return_delivered());
  cover property (@(posedge clk) disable iff (!rst_n)
      redirect_valid && redirect.cause == RD_MISPREDICT && redirect.cfi == CFI_RET);
  cover property (@(posedge clk) disable iff (!rst_n)
      redirect_valid && redirect.cause == RD_REFETCH && commit_valid);

  // The port checker watches the ports alone, so it runs on a netlist too.
  // The prefetcher monitor reads the design's own registers and is left out
  // there.
  wh_tb_port_checker #(
      .CFG(CFG)
  ) u_port_checker (
      .clk(clk),
      .rst_n(rst_n),
      .apb_req(apb_req),
      .apb_rsp(apb_rsp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_ar(m_axi_ar),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_r(m_axi_r),
      .deliver_valid(deliver_valid),
      .deliver_uop(deliver_uop),
      .deliver_ready(deliver_ready),
      .redirect_valid(redirect_valid),
      .redirect(redirect),
      .commit_valid(commit_valid),
      .commit(commit),
      .walk_req_valid(walk_req_valid),
      .walk_req_ready(walk_req_ready),
      .walk_req(walk_req),
      .walk_rsp_valid(walk_rsp_valid),
      .walk_rsp(walk_rsp),
      .err_irq(err_irq)
  );

`ifndef WH_GATE_LEVEL
  wh_tb_cgp_monitor u_cgp_monitor (
      .clk(clk),
      .rst_n(rst_n)
  );
`endif

endmodule

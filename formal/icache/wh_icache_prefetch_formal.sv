// Formal harness of the I-cache prefetch path with its cache, ITLB and MSHR sides left free.
module wh_icache_prefetch_formal
  import wh_pkg::*;
#(
    parameter int unsigned WAYS = 2,
    parameter int unsigned SETS = 8,
    parameter int unsigned MSHRS = 4,
    parameter int unsigned PF_CAP = 2,
    parameter int unsigned FILTER_ENTRIES = 2,
    parameter int unsigned QUEUE_DEPTH = 6,
    localparam int unsigned NBANK = 4,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned ROW_W = SET_W - 2,
    localparam int unsigned WAY_W = $clog2(WAYS),
    localparam int unsigned TAG_W = PA_W - PAGE_OFF_W,
    localparam int unsigned LINE_W = PA_W - LINE_OFF_W,
    localparam int unsigned CNT_W = $clog2(MSHRS + 1),
    localparam int unsigned CAP_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic fence_i,
    input logic kill,
    input logic [CAP_W-1:0] pf_cap,
    input logic ra_valid,
    input wh_line_req_t ra_req,
    input logic cgp_valid,
    input wh_cgp_req_t cgp_req,
    input wh_xlate_t itlb_pf_rsp,
    input logic [NBANK-1:0][WAYS-1:0][TAG_W-1:0] pr_tag,
    input logic [NBANK-1:0][WAYS-1:0] pr_perr,
    input logic [1:0][NBANK-1:0][WAYS-1:0] vr_valid,
    input logic ins_valid,
    input logic [SET_W-1:0] ins_set,
    input logic dm_starved,
    input logic free_any,
    input logic [CNT_W-1:0] pf_cnt,
    input logic m_hit,
    input logic vic_found,
    input logic alloc_grant,
    input logic demand_touch
);

  // ---------------------------------------------------------------------------
  // DESIGN UNDER TEST
  // ---------------------------------------------------------------------------
  logic ra_ready;
  logic cgp_ready;
  logic itlb_pf_req_valid;
  logic [VA_W-1:0] itlb_pf_req_va;
  logic [NBANK-1:0][ROW_W-1:0] pr_row;
  logic [NBANK-1:0][WAYS-1:0] pr_re;
  logic [1:0][NBANK-1:0][ROW_W-1:0] vr_row;
  logic [LINE_W-1:0] m_line;
  logic [SET_W-1:0] vic_set;
  logic alloc_req;
  logic [LINE_W-1:0] alloc_line;
  logic alloc_pf;
  logic [NBANK-1:0] rf_valid;
  logic [NBANK-1:0][SET_W-1:0] rf_set;
  logic [NBANK-1:0][WAY_W-1:0] rf_way;
  logic [3:0] dropped;

  wh_icache_prefetch #(
      .WAYS(WAYS),
      .SETS(SETS),
      .MSHRS(MSHRS),
      .PF_CAP(PF_CAP),
      .FILTER_ENTRIES(FILTER_ENTRIES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fence_i(fence_i),
      .kill(kill),
      .pf_cap(pf_cap),
      .ra_valid(ra_valid),
      .ra_ready(ra_ready),
      .ra_req(ra_req),
      .cgp_valid(cgp_valid),
      .cgp_ready(cgp_ready),
      .cgp_req(cgp_req),
      .itlb_pf_req_valid(itlb_pf_req_valid),
      .itlb_pf_req_va(itlb_pf_req_va),
      .itlb_pf_rsp(itlb_pf_rsp),
      .pr_row(pr_row),
      .pr_re(pr_re),
      .pr_tag(pr_tag),
      .pr_perr(pr_perr),
      .vr_row(vr_row),
      .vr_valid(vr_valid),
      .ins_valid(ins_valid),
      .ins_set(ins_set),
      .dm_starved(dm_starved),
      .free_any(free_any),
      .pf_cnt(pf_cnt),
      .m_line(m_line),
      .m_hit(m_hit),
      .vic_set(vic_set),
      .vic_found(vic_found),
      .alloc_req(alloc_req),
      .alloc_line(alloc_line),
      .alloc_pf(alloc_pf),
      .alloc_grant(alloc_grant),
      .demand_touch(demand_touch),
      .rf_valid(rf_valid),
      .rf_set(rf_set),
      .rf_way(rf_way),
      .dropped(dropped)
  );

  // ---------------------------------------------------------------------------
  // RESET AND ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;
  always_comb if (init) assume (!rst_n);

  // The MSHRs grant only what is asked and never hold more call-graph fills
  // than the configured cap. The second pair of a call-graph request lies in
  // the first one's page and in the other half.
  always_comb begin
    if (rst_n) begin
      if (alloc_grant) assume (alloc_req);
      assume (32'(pf_cnt) <= PF_CAP);
      if (cgp_valid && cgp_req.second.lines != '0) begin
        assume (cgp_req.second.pair[VA_W-1:PAGE_OFF_W] == cgp_req.first.pair[VA_W-1:PAGE_OFF_W]);
        assume (cgp_req.second.pair[LINE_OFF_W+1] != cgp_req.first.pair[LINE_OFF_W+1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LINE ACCOUNT
  // ---------------------------------------------------------------------------
  // Every line taken on either port outside a flush cycle is dropped and
  // counted, or allocated, or still waits in a slot, the compare stage or the
  // queue. Drops at the ports are counted a cycle late. Lines taken in a
  // flush cycle are dropped uncounted, as if refused.
  function automatic int unsigned count(logic [NBANK-1:0] lines);
    return 32'(lines[0]) + 32'(lines[1]) + 32'(lines[2]) + 32'(lines[3]);
  endfunction

  int unsigned taken;
  int unsigned waiting;
  logic [7:0] balance_q;
  logic flushing;
  logic flush_q;
  logic queue_dead;

  assign flushing = fence_i || kill;

  always_comb begin
    queue_dead = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < 32'(u_dut.q_cnt_q) && !u_dut.q_dead_q[i]) queue_dead = 1'b0;
    end
  end

  always_comb begin
    taken = 0;
    if (ra_valid && ra_ready && !flushing) taken = taken + 1;
    if (cgp_valid && cgp_ready && !flushing) taken = taken + count(u_dut.cgp_in_g.lines);
    waiting = 32'(u_dut.q_cnt_q);
    if (u_dut.ra_h_valid_q) waiting = waiting + count(u_dut.ra_h_q.lines);
    if (u_dut.cgp_h_valid_q) waiting = waiting + count(u_dut.cgp_h_q.lines);
    if (u_dut.p1_valid_q) waiting = waiting + count(u_dut.p1_lines_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= '0;
      flush_q   <= 1'b0;
    end else begin
      balance_q <= balance_q + 8'(taken) - 8'(dropped) - 8'(alloc_grant);
      flush_q   <= flushing;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      ap_account : assert (32'(balance_q) == waiting + 32'(u_dut.drop_run));
      ap_queue_bound : assert (32'(u_dut.q_cnt_q) <= QUEUE_DEPTH);
      ap_drop_bound : assert (32'(u_dut.drop_run) + 32'(u_dut.drop_p1) + 32'(u_dut.h_drop) <= 10);
      ap_slots :
      assert ((!u_dut.ra_h_valid_q
               || (u_dut.ra_h_q.lines != '0 && (u_dut.ra_h_q.lines & (u_dut.ra_h_q.lines - 1)) == '0))
              && (!u_dut.cgp_h_valid_q || u_dut.cgp_h_q.lines != '0)
              && (!u_dut.p1_valid_q || u_dut.p1_lines_q != '0));
      ap_refresh_idle : assert (rf_valid == '0 || !demand_touch);
      ap_flush_empties :
      assert (!flush_q || (!u_dut.ra_h_valid_q && !u_dut.cgp_h_valid_q && !u_dut.p1_valid_q));
      ap_flush_kills_queue : assert (!flush_q || queue_dead);
      ap_flush_no_alloc : assert (!flush_q || !alloc_req);
      ap_demand_first : assert (!dm_starved || !alloc_req);
      ap_cap : assert (!(alloc_req && alloc_pf) || pf_cnt < u_dut.cap_q);
      ap_cap_holds :
      assert (!(u_dut.h_drop && u_dut.q_pf_q[0] && !u_dut.class_ok)
              || u_dut.q_dead_q[0] || u_dut.q_stale_q[0] || m_hit || u_dut.cap_q == '0);
      ap_run_ahead_room :
      assert (!(u_dut.take && u_dut.pick_cgp) || 32'(u_dut.cgp_need) < QUEUE_DEPTH);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cp_four_queued : cover (u_dut.pass == 4'b1111);
      cp_queue_full : cover (32'(u_dut.q_cnt_q) == QUEUE_DEPTH);
      cp_four_refresh : cover (rf_valid == 4'b1111);
      cp_rotate : cover (u_dut.rotate);
      cp_ten_drops : cover (dropped == 4'd10);
    end
  end

endmodule

// ---------------------------------------------------------------------------
// DUT
// ---------------------------------------------------------------------------
logic clk;
logic rst_n;
wh_priv_e priv;
wh_satp_t satp;
wh_sfence_t sfence;
logic flush_all;
logic dm_req_valid;
logic [VA_W-1:0] dm_req_va;
logic dm_req_hi_fault;
wh_xlate_t dm_rsp;
logic pf_req_valid;
logic [VA_W-1:0] pf_req_va;
wh_xlate_t pf_rsp;
logic walk_req_valid;
logic walk_req_ready;
wh_walk_req_t walk_req;
logic walk_rsp_valid;
wh_walk_rsp_t walk_rsp;
logic walk_busy;

wh_itlb #(
    .CFG(CFG),
    .walk_req_t(wh_walk_req_t),
    .walk_rsp_t(wh_walk_rsp_t)
) dut (
    .clk(clk),
    .rst_n(rst_n),
    .priv(priv),
    .satp(satp),
    .sfence(sfence),
    .flush_all(flush_all),
    .dm_req_valid(dm_req_valid),
    .dm_req_va(dm_req_va),
    .dm_req_hi_fault(dm_req_hi_fault),
    .dm_rsp(dm_rsp),
    .pf_req_valid(pf_req_valid),
    .pf_req_va(pf_req_va),
    .pf_rsp(pf_rsp),
    .walk_req_valid(walk_req_valid),
    .walk_req_ready(walk_req_ready),
    .walk_req(walk_req),
    .walk_rsp_valid(walk_rsp_valid),
    .walk_rsp(walk_rsp),
    .walk_busy(walk_busy)
);

initial clk = 1'b0;
always #5 clk = ~clk;

// Predecode and aligner: fetch packets in, program-order instructions out.
module wh_aligner
  import wh_pkg::*;
  import wh_aligner_pkg::*;
#(
    parameter wh_cfg_t CFG = WH_CFG_LARGE
) (
    input logic clk,
    input logic rst_n,
    input wh_flush_t flush,
    input logic [XLEN-1:0] hi_tval,
    input logic xlate_on,

    input logic fpkt_valid,
    output logic fpkt_ready,
    input wh_fetch_pkt_t fpkt,

    output logic [CFG.decode_w-1:0] inst_valid,
    output wh_inst_t inst[CFG.decode_w],
    input logic inst_ready,

    output logic pd_redirect_valid,
    output wh_pd_redirect_t pd_redirect,
    output logic pd_valid,
    output wh_ftq_ptr_t pd_ptr,
    output wh_pd_info_t pd,
    output logic holds_parcel
);

  localparam int unsigned BUFFER_DEPTH = 4;

  function automatic logic flushed(wh_ftq_ptr_t ptr);
    return flush.valid && (flush.all || !ftq_older(ptr, flush.ptr));
  endfunction

  // ---------------------------------------------------------------------------
  // F3 INPUT REGISTER
  // ---------------------------------------------------------------------------
  // The packet is registered before predecode, so that the I-cache's way
  // select and the predecode chain fall in separate cycles. A spare register
  // takes the packet that arrives while F3 stalls, which lets fpkt_ready come
  // straight from a flop at full rate.
  logic pkt_valid;
  wh_fetch_pkt_t pkt;
  logic spare_valid;
  wh_fetch_pkt_t spare;
  logic accept;
  logic pkt_free;

  logic take;
  logic take_ok;
  logic f3_ready;

  assign fpkt_ready = !spare_valid;
  assign accept = fpkt_valid && !spare_valid && !flushed(fpkt.ptr);
  assign take = pkt_valid && f3_ready;
  assign take_ok = take && !flushed(pkt.ptr);
  assign pkt_free = !pkt_valid || take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else if (pkt_free) begin
      pkt_valid   <= spare_valid ? !flushed(spare.ptr) : accept;
      spare_valid <= 1'b0;
    end else begin
      pkt_valid   <= !flushed(pkt.ptr);
      spare_valid <= spare_valid ? !flushed(spare.ptr) : accept;
    end
  end

  always_ff @(posedge clk) begin
    if (pkt_free) begin
      pkt <= spare_valid ? spare : fpkt;
    end
    if (!spare_valid) begin
      spare <= fpkt;
    end
  end

  // ---------------------------------------------------------------------------
  // RESTART OFFSET
  // ---------------------------------------------------------------------------
  // After a watchdog or refetch flush the bytes before the restart point are
  // dropped, which may take the whole block and the second parcel of an
  // instruction split across its end. The rest is carried into the next block
  // only when the block falls through, because only then is that block
  // sequential.
  logic skip_valid;
  logic skip_carried;  // the skip is the second parcel of the block before
  wh_ftq_ptr_t skip_ptr;
  logic [BLOCK_OFF_W:0] skip_off;
  logic skip_hit;
  logic [POS_W:0] pkt_skip;

  assign skip_hit = skip_valid && (pkt.ptr == skip_ptr);
  assign pkt_skip = skip_hit ? skip_off[BLOCK_OFF_W:1] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_valid <= 1'b0;
      skip_carried <= 1'b0;
      skip_ptr <= '0;
      skip_off <= '0;
    end else if (flush.valid && flush.all) begin
      skip_valid <= 1'b0;
    end else if (flush.valid && ((flush.src == FL_WATCHDOG) || (flush.src == FL_REFETCH))) begin
      skip_valid <= flush.off != '0;
      skip_carried <= 1'b0;
      skip_ptr <= flush.ptr;
      skip_off <= flush.off;
    end else if (take_ok && skip_hit) begin
      if ((skip_off > {1'b0, pkt.block.len}) && !pkt.block.taken) begin
        skip_carried <= 1'b1;
        skip_ptr <= ptr_inc(pkt.ptr, CFG.ftq_entries);
        skip_off <= skip_off - {1'b0, pkt.block.len};
      end else begin
        skip_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // F3 PREDECODE
  // ---------------------------------------------------------------------------
  logic space;
  logic tail_pending;
  logic tail_blocked;
  logic [PARCEL_W-1:0] tail_first;
  wh_al_entry_t entry;
  logic entry_live;
  wh_al_tail_t tail;
  wh_pd_info_t pd_info;
  logic squash_wr;

  // Nothing is taken while a redirect waits for its flush or while a parcel
  // waits on a redirect of its own block.
  assign f3_ready = space && !tail_blocked && !pd_redirect_valid;

  wh_aligner_predecode #(
      .CFG(CFG)
  ) u_predecode (
      .clk(clk),
      .rst_n(rst_n),
      .pkt_valid(take),
      .pkt(pkt),
      .skip_pos(pkt_skip),
      .skip_split(skip_hit && skip_carried),
      .tail_pending(tail_pending),
      .tail_first(tail_first),
      .entry(entry),
      .entry_live(entry_live),
      .tail(tail),
      .pd(pd_info)
  );

  // ---------------------------------------------------------------------------
  // F4 COMPACTION
  // ---------------------------------------------------------------------------
  wh_aligner_compact #(
      .CFG  (CFG),
      .DEPTH(BUFFER_DEPTH)
  ) u_compact (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .hi_tval(hi_tval),
      .xlate_on(xlate_on),
      .wr_valid(take_ok),
      .wr_live(entry_live),
      .wr_entry(entry),
      .wr_tail(tail),
      .space(space),
      .tail_pending(tail_pending),
      .tail_first(tail_first),
      .tail_blocked(tail_blocked),
      .squash_wr(squash_wr),
      .holds_parcel(holds_parcel),
      .inst_valid(inst_valid),
      .inst(inst),
      .inst_ready(inst_ready),
      .pd_redirect_valid(pd_redirect_valid),
      .pd_redirect(pd_redirect)
  );

  // ---------------------------------------------------------------------------
  // PREDECODE SUMMARY
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pd_valid <= 1'b0;
    end else begin
      pd_valid <= take_ok && !squash_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (take_ok) begin
      pd_ptr <= pkt.ptr;
      pd <= pd_info;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset in disable iff is not a synchronous reset of any flop.
  /* verilator lint_off SYNCASYNCNET */
  a_fpkt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpkt_valid && !fpkt_ready && !flush.valid |=> fpkt_valid && $stable(
      fpkt
  ));

  a_input_order :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> pkt_valid && ftq_older(
      pkt.ptr, spare.ptr
  ));

  a_skip_names_packet :
  assert property (@(posedge clk) disable iff (!rst_n) take_ok && skip_valid |-> skip_hit);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

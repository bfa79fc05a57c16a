// AXI4 read subordinate standing for the L2: random latency, any order of
// IDs, interleaved beats, AR backpressure and error responses on chosen lines.
class wh_tb_axi;
  typedef bit [PA_W-LINE_OFF_W-1:0] line_index_t;

  typedef struct {
    bit [AXI_ID_W-1:0] id;
    bit [PA_W-1:0] address;
    bit [AXI_DATA_W-1:0] data0;
    bit [AXI_DATA_W-1:0] data1;
    bit [1:0] resp0;
    bit [1:0] resp1;
    int unsigned beat;
    bit refill;  // the line was filled before, since the last reset
    longint unsigned request_cycle;
    longint unsigned ready_cycle;
  } fill_t;

  // A fill answered with an error, for the error-log checks.
  typedef struct {
    line_index_t line;
    longint unsigned request_cycle;
    longint unsigned beat_cycle;
  } error_fill_t;

  wh_tb_options options;
  wh_tb_random random;
  wh_tb_memory memory;

  fill_t fills[$];
  bit [1:0] error_lines[line_index_t];  // response given on every fill of the line
  // Lines whose error was cleared while a fill with an error beat was still
  // outstanding: a fetch may merge into that fill and fault once more. The
  // next clear of the line, after that fault, decides again.
  bit stale_error_lines[line_index_t];
  longint unsigned last_request[line_index_t];
  bit filled[line_index_t];  // lines whose last beat has landed since the last reset

  // since the last reset
  error_fill_t error_fill_list[$];
  longint unsigned first_error_beat[line_index_t];
  longint unsigned fault_commits[line_index_t];  // access faults from these lines committed

  // next-cycle outputs
  bit arready;
  bit rvalid;
  wh_axi_r_t r;
  int unsigned presented;  // index into fills of the beat on R

  // LATE ERRORS
  // Once the measurement window opens, the next lines requested on AR
  // answer with errors from then on, so that warmed-up prefetches meet them.
  int unsigned late_error_lines;
  bit window_open;
  line_index_t late_lines[$];

  int unsigned errors;
  longint unsigned requests;
  longint unsigned error_beats;

  function new(wh_tb_options options, wh_tb_random random, wh_tb_memory memory);
    this.options = options;
    this.random  = random;
    this.memory  = memory;
    void'($value$plusargs("axi_err_late=%d", late_error_lines));
    reset();
  endfunction

  function void reset();
    fills.delete();
    error_fill_list.delete();
    first_error_beat.delete();
    fault_commits.delete();
    stale_error_lines.delete();
    filled.delete();
    window_open = 0;
    late_lines.delete();
    arready = 0;
    rvalid = 0;
    r = '0;
  endfunction

  function void mark_error(bit [PA_W-1:0] address);
    bit [1:0] resp;
    resp = random.percent(options.axi_err_decerr_pct) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    error_lines[address[PA_W-1:LINE_OFF_W]] = resp;
  endfunction

  // The boot and trap stubs stay clean, because the backend cannot take a
  // fault inside them.
  function bit stub_page(bit [PA_W-1:0] address);
    return address[PA_W-1:PAGE_OFF_W] == options.trap_stub_pc[PA_W-1:PAGE_OFF_W]
           || address[PA_W-1:PAGE_OFF_W] == options.boot_stub_pc[PA_W-1:PAGE_OFF_W];
  endfunction

  function void open_window();
    window_open = 1;
  endfunction

  function bit line_has_error(bit [PA_W-1:0] address);
    return error_lines.exists(address[PA_W-1:LINE_OFF_W]);
  endfunction

  function void clear_error(bit [PA_W-1:0] address);
    line_index_t index = address[PA_W-1:LINE_OFF_W];
    error_lines.delete(index);
    stale_error_lines.delete(index);
    foreach (fills[i]) begin
      if (fills[i].address[PA_W-1:LINE_OFF_W] == index
          && (fills[i].resp0 != AXI_RESP_OKAY || fills[i].resp1 != AXI_RESP_OKAY)) begin
        stale_error_lines[index] = 1'b1;
      end
    end
  endfunction

  function bit line_may_error(bit [PA_W-1:0] address);
    return stale_error_lines.exists(address[PA_W-1:LINE_OFF_W]);
  endfunction

  // Some fill of the line had an error beat in this cycle or before.
  function bit error_fill_before(bit [PA_W-1:0] address, longint unsigned cycle);
    line_index_t index = address[PA_W-1:LINE_OFF_W];
    return first_error_beat.exists(index) && first_error_beat[index] <= cycle;
  endfunction

  function void note_fault_commit(bit [PA_W-1:0] address, longint unsigned cycle);
    line_index_t index = address[PA_W-1:LINE_OFF_W];
    if (line_has_error(address) && !fault_commits.exists(index)) fault_commits[index] = cycle;
  endfunction

  function bit line_requested_since(bit [PA_W-1:0] address, longint unsigned cycle);
    line_index_t index = address[PA_W-1:LINE_OFF_W];
    return last_request.exists(index) && last_request[index] >= cycle;
  endfunction

  function bit busy();
    return fills.size() != 0;
  endfunction

  // A burst of the line is outstanding.
  function bit line_in_flight(bit [PA_W-1:0] address);
    foreach (fills[i]) begin
      if (fills[i].address[PA_W-1:LINE_OFF_W] == address[PA_W-1:LINE_OFF_W]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The R beat presented in the next cycle is the last of its burst.
  function bit last_beat_next();
    return rvalid && r.last;
  endfunction

  // The same, for a burst of a line that an earlier burst already filled.
  function bit refill_last_beat_next();
    return rvalid && r.last && fills[presented].refill;
  endfunction

  // One cycle: the handshakes seen now, then the outputs of the next cycle.
  function void step(longint unsigned cycle, bit in_reset, bit arvalid, wh_axi_ar_t ar, bit rready);
    if (in_reset) begin
      reset();
      return;
    end

    // R handshake of this cycle
    if (rvalid && rready) begin
      fill_t fill = fills[presented];
      if (r.resp != AXI_RESP_OKAY) note_error_beat(fill, cycle);
      fill.beat++;
      if (fill.beat == 2) begin
        filled[fill.address[PA_W-1:LINE_OFF_W]] = 1'b1;
        fills.delete(presented);
      end else begin
        fills[presented] = fill;
      end
      rvalid = 0;
    end

    // AR handshake of this cycle
    if (arvalid && arready) accept(cycle, ar);

    arready = random.percent(options.arready_pct);
    if (!rvalid || rready) choose_beat(cycle);
  endfunction

  function void note_error_beat(fill_t fill, longint unsigned cycle);
    error_fill_t entry;
    entry.line = fill.address[PA_W-1:LINE_OFF_W];
    entry.request_cycle = fill.request_cycle;
    entry.beat_cycle = cycle;
    error_fill_list.push_back(entry);
    if (!first_error_beat.exists(entry.line)) first_error_beat[entry.line] = cycle;
  endfunction

  function void accept(longint unsigned cycle, wh_axi_ar_t ar);
    fill_t fill;
    bit [1:0] resp;
    line_index_t index = ar.addr[PA_W-1:LINE_OFF_W];
    foreach (fills[i]) begin
      if (fills[i].id == ar.id) begin
        $error("axi: ARID %0d reused while its burst is outstanding", ar.id);
        errors++;
      end
    end
    requests++;
    last_request[index] = cycle;
    if (window_open && late_lines.size() < late_error_lines && !error_lines.exists(index)
        && !stub_page(ar.addr)) begin
      late_lines.push_back(index);
      mark_error(ar.addr);
      $display("axi: cycle %0d: line %h answers with errors from now on", cycle, ar.addr);
    end
    fill.id = ar.id;
    fill.address = ar.addr;
    fill.data0 = memory.read_beat(ar.addr, 0);
    fill.data1 = memory.read_beat(ar.addr, 1);
    fill.resp0 = AXI_RESP_OKAY;
    fill.resp1 = AXI_RESP_OKAY;
    if (error_lines.exists(index)) begin
      resp = error_lines[index];
      case (random.below(
          3
      ))
        0: fill.resp0 = resp;
        1: fill.resp1 = resp;
        default: begin
          fill.resp0 = resp;
          fill.resp1 = resp;
        end
      endcase
      // Data under an error response is garbage, so any use of it shows.
      if (fill.resp0 != AXI_RESP_OKAY) fill.data0 = {4{random.next()}};
      if (fill.resp1 != AXI_RESP_OKAY) fill.data1 = {4{random.next()}};
    end
    fill.beat = 0;
    fill.refill = filled.exists(index);
    fill.request_cycle = cycle;
    fill.ready_cycle = cycle +
        random.triangle(options.axi_lat_min, options.axi_lat_mode, options.axi_lat_max);
    fills.push_back(fill);
  endfunction

  function void choose_beat(longint unsigned cycle);
    int unsigned candidates[$];
    fill_t fill;
    rvalid = 0;
    foreach (fills[i]) begin
      if (fills[i].ready_cycle <= cycle) begin
        candidates.push_back(i);
        if (options.axi_in_order) break;
      end else if (options.axi_in_order) begin
        break;
      end
    end
    if (candidates.size() == 0) return;
    presented = candidates[random.below(candidates.size())];
    fill = fills[presented];
    rvalid = 1;
    r.id = fill.id;
    r.data = fill.beat == 0 ? fill.data0 : fill.data1;
    r.resp = fill.beat == 0 ? fill.resp0 : fill.resp1;
    r.last = fill.beat == 1;
    if (r.resp != AXI_RESP_OKAY) error_beats++;
  endfunction
endclass

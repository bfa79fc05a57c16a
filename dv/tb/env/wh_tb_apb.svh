// APB4 requester making occasional reads and writes. Every access must end
// in its access phase with PSLVERR while the register block is absent.
class wh_tb_apb;
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } phase_e;

  wh_tb_options    options;
  wh_tb_random     random;

  phase_e          phase;
  wh_apb_req_t     req;
  int unsigned     wait_cycles;
  int unsigned     errors;
  longint unsigned accesses;
  bit              poke;  // start an access in the next cycle

  function new(wh_tb_options options, wh_tb_random random);
    this.options = options;
    this.random  = random;
    reset();
  endfunction

  function void reset();
    phase = APB_IDLE;
    req = '0;
    wait_cycles = 0;
    poke = 0;
  endfunction

  function void step(bit in_reset, wh_apb_rsp_t rsp);
    if (in_reset) begin
      // requests may stand during reset; only the response is checked
      if (rsp.pready) begin
        $error("apb: PREADY during reset");
        errors++;
      end
      if (phase == APB_SETUP) phase = APB_ACCESS;
      if (phase == APB_ACCESS) drive_access();
      return;
    end
    case (phase)
      APB_SETUP: begin
        phase = APB_ACCESS;
        drive_access();
      end
      APB_ACCESS: begin
        if (rsp.pready) begin
          accesses++;
          if (!rsp.pslverr) begin
            $error("apb: access to %h ended without PSLVERR", req.paddr);
            errors++;
          end
          phase = APB_IDLE;
          req = '0;
          wait_cycles = 0;
        end else if (++wait_cycles > 1000) begin
          $error("apb: access to %h never completed", req.paddr);
          errors++;
          phase = APB_IDLE;
          req   = '0;
        end
      end
      default: ;
    endcase
    if (phase == APB_IDLE && (poke || random.per_mille(options.apb_pm))) begin
      poke = 0;
      phase = APB_SETUP;
      req = '0;
      req.psel = 1;
      req.pwrite = random.percent(50);
      req.paddr = APB_ADDR_W'(random.below(1 << APB_ADDR_W)) & ~APB_ADDR_W'(3);
      req.pwdata = APB_DATA_W'(random.next());
      req.pstrb = req.pwrite ? 4'hf : 4'h0;
      req.pprot = 3'b000;
    end
  endfunction

  function void drive_access();
    req.penable = 1;
  endfunction
endclass

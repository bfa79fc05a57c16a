// Test knobs, read once from the plusargs.
class wh_tb_options;
  string case_name = "";
  string hex_path = "";
  string trace_path = "";
  string info_path = "";
  int unsigned seed = 1;

  // translation and privilege of the program
  string mode_name = "bare";
  bit [3:0] satp_mode = SATP_BARE;
  wh_priv_e priv = PRIV_M;
  int unsigned asid = 5;
  int unsigned phys_offset_gb = 1;  // PA = VA + this many GB under translation
  int unsigned page_4k_weight = 6;
  int unsigned page_2m_weight = 3;
  int unsigned page_1g_weight = 1;
  bit [63:0] boot_stub_pc = 64'h7fff_f000;
  bit [63:0] trap_stub_pc = 64'h7fff_f100;
  bit [63:0] va_offset = 0;  // added to every traced address, modulo 2^64

  // second address space: alt_pages pages of the image from alt_base appear
  // at alt_va under ASID alt_asid, which maps every other page as asid does
  bit [63:0] alt_base = 0;
  int unsigned alt_pages = 0;
  bit [63:0] alt_va = 0;
  int unsigned alt_asid = 9;

  // AXI memory
  int unsigned axi_lat_min = 4;
  int unsigned axi_lat_mode = 16;
  int unsigned axi_lat_max = 40;
  bit axi_in_order = 0;
  int unsigned arready_pct = 100;
  int unsigned axi_err_lines = 0;  // code lines answered with an error
  bit axi_err_split = 0;  // lines holding the second half of a split instruction
  int unsigned axi_err_gap = 0;  // lines near the code that hold none of its instructions
  int unsigned axi_err_decerr_pct = 50;

  // walker
  int unsigned walk_lat_min = 4;
  int unsigned walk_lat_max = 30;
  int unsigned walk_ready_pct = 100;
  int unsigned fault_pages = 0;  // code pages that start out faulting
  bit fault_split = 0;  // pages holding the second half of a split instruction
  bit refault_split = 0;  // the trap stub's SFENCE.VMA unmaps the other split pages again
  bit fault_access = 0;  // walker access faults among the kinds
  bit fault_perm = 1;  // X, A, U and superpage checks among the kinds

  // backend
  int unsigned deliver_ready_pct = 100;
  int unsigned resolve_min = 1;
  int unsigned resolve_max = 12;
  int unsigned complete_min = 2;
  int unsigned complete_max = 20;
  int unsigned commit_width = 8;
  int unsigned window_size = 256;
  int unsigned refetch_pm = 0;  // per mille of commits followed by a refetch
  int unsigned interrupt_pm = 0;  // per mille of commits preceded by an interrupt
  string interrupt_pc = "";  // pcs, comma-separated: interrupts only in front of these
  int unsigned interrupt_gap = 0;  // least cycles from one interrupt to the next
  bit refetch_on_fill = 0;  // refetch in the cycle a fill's last beat lands
  int unsigned refetch_mispredicted_pm = 0;  // per mille of mispredicted transfers refetched after
  int unsigned fence_line_in_flight_min = 0;  // FENCE.I with a fill of a line it patches
  int unsigned refill_redirect_min = 0;  // such refetches as a line filled before lands again
  bit trap_direct = 0;  // traps return at once instead of through the stub
  bit refetch_at_transfer = 0;  // a mispredicted transfer is refetched once at its commit
  bit block_check = 0;  // every micro-op lies in the window and page of its block's start
  bit wrong_path_check = 0;  // wrong-path micro-ops decode the code in memory at their pc
  int unsigned early_commit_cycle = 0;  // nonzero: a commit in this cycle after reset
  int unsigned early_commit_ptr = 0;

  // reset in traffic
  int unsigned resets = 0;
  int unsigned reset_after_min = 200;
  int unsigned reset_after_max = 3000;
  int unsigned reset_hold_min = 1;
  int unsigned reset_hold_max = 20;
  bit reset_poke = 1;  // traffic on every port in the first cycle out of reset

  // parity flips and APB traffic
  int unsigned flip_pm = 0;  // per mille of cycles with a RAM bit flip
  bit flip_all_rams = 0;  // every RAM the flips may reach must take one
  bit flip_in_turn = 0;  // with flip_all_rams, the RAMs take their flips in turn
  int unsigned apb_pm = 5;
  int unsigned apb_irq_pct = 25;  // per cycle of err_irq, chance to start draining the log
  int unsigned apb_close_wait = 200;  // cycles from the end of the program to the closing reads
  string apb_write = "same,uc_enter,throttle,err_pop,err_clear,cnt_clear";  // writes allowed
  string apb_init = "";  // settings written after every reset, name:value,...
  string apb_expect = "";  // record kinds the log must show
  bit apb_expect_irq_fall = 0;
  int unsigned data_flip_period = 0;  // cycles between flips of one bit in every I-cache data row

  // limits and measurements
  int unsigned watchdog_cycles = 20000;
  longint unsigned max_cycles = 5_000_000;
  int watchdog_max = -1;  // at least 0: the most WATCHDOG restarts the counter may show
  int unsigned redirect_limit = 0;  // nonzero: fail on a slower redirect on a cache hit
  int unsigned min_rate_milli = 0;  // nonzero: fail below this many micro-ops per 1000 cycles
  int unsigned error_limit = 0;  // errors tolerated before the test stops; it fails anyway
  int unsigned verbose = 0;

  function void read_plusargs();
    string text;
    void'($value$plusargs("case=%s", case_name));
    if (!$value$plusargs("hex=%s", hex_path)) hex_path = {case_name, ".hex"};
    if (!$value$plusargs("trace=%s", trace_path)) trace_path = {case_name, ".trace"};
    if (!$value$plusargs("info=%s", info_path)) info_path = {case_name, ".info"};
    void'($value$plusargs("seed=%d", seed));

    if ($value$plusargs("mode=%s", mode_name)) begin
      case (mode_name)
        "sv39":  satp_mode = SATP_SV39;
        "sv48":  satp_mode = SATP_SV48;
        default: satp_mode = SATP_BARE;
      endcase
    end
    if ($value$plusargs("priv=%s", text)) begin
      case (text)
        "U", "u": priv = PRIV_U;
        "S", "s": priv = PRIV_S;
        default:  priv = PRIV_M;
      endcase
    end
    void'($value$plusargs("asid=%d", asid));
    void'($value$plusargs("phys_offset_gb=%d", phys_offset_gb));
    void'($value$plusargs("page_4k_weight=%d", page_4k_weight));
    void'($value$plusargs("page_2m_weight=%d", page_2m_weight));
    void'($value$plusargs("page_1g_weight=%d", page_1g_weight));
    void'($value$plusargs("boot_stub_pc=%h", boot_stub_pc));
    void'($value$plusargs("trap_stub_pc=%h", trap_stub_pc));
    void'($value$plusargs("va_offset=%h", va_offset));
    void'($value$plusargs("alt_base=%h", alt_base));
    void'($value$plusargs("alt_pages=%d", alt_pages));
    void'($value$plusargs("alt_va=%h", alt_va));
    void'($value$plusargs("alt_asid=%d", alt_asid));

    void'($value$plusargs("axi_lat_min=%d", axi_lat_min));
    void'($value$plusargs("axi_lat_mode=%d", axi_lat_mode));
    void'($value$plusargs("axi_lat_max=%d", axi_lat_max));
    axi_in_order = $test$plusargs("axi_in_order");
    void'($value$plusargs("arready_pct=%d", arready_pct));
    void'($value$plusargs("axi_err_lines=%d", axi_err_lines));
    axi_err_split = $test$plusargs("axi_err_split");
    void'($value$plusargs("axi_err_decerr_pct=%d", axi_err_decerr_pct));
    void'($value$plusargs("axi_err_gap=%d", axi_err_gap));

    void'($value$plusargs("walk_lat_min=%d", walk_lat_min));
    void'($value$plusargs("walk_lat_max=%d", walk_lat_max));
    void'($value$plusargs("walk_ready_pct=%d", walk_ready_pct));
    void'($value$plusargs("fault_pages=%d", fault_pages));
    fault_split   = $test$plusargs("fault_split");
    refault_split = $test$plusargs("refault_split");
    fault_access  = $test$plusargs("fault_access");
    if ($test$plusargs("no_fault_perm")) fault_perm = 0;

    void'($value$plusargs("deliver_ready_pct=%d", deliver_ready_pct));
    void'($value$plusargs("resolve_min=%d", resolve_min));
    void'($value$plusargs("resolve_max=%d", resolve_max));
    void'($value$plusargs("complete_min=%d", complete_min));
    void'($value$plusargs("complete_max=%d", complete_max));
    void'($value$plusargs("commit_width=%d", commit_width));
    void'($value$plusargs("window_size=%d", window_size));
    void'($value$plusargs("refetch_pm=%d", refetch_pm));
    void'($value$plusargs("interrupt_pm=%d", interrupt_pm));
    void'($value$plusargs("interrupt_pc=%s", interrupt_pc));
    void'($value$plusargs("interrupt_gap=%d", interrupt_gap));
    refetch_on_fill = $test$plusargs("refetch_on_fill");
    void'($value$plusargs("refetch_mispredicted_pm=%d", refetch_mispredicted_pm));
    void'($value$plusargs("fence_line_in_flight_min=%d", fence_line_in_flight_min));
    void'($value$plusargs("refill_redirect_min=%d", refill_redirect_min));
    trap_direct = $test$plusargs("trap_direct");
    refetch_at_transfer = $test$plusargs("refetch_at_transfer");
    block_check = $test$plusargs("block_check");
    wrong_path_check = $test$plusargs("wrong_path_check");
    void'($value$plusargs("early_commit_cycle=%d", early_commit_cycle));
    void'($value$plusargs("early_commit_ptr=%d", early_commit_ptr));

    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("reset_after_min=%d", reset_after_min));
    void'($value$plusargs("reset_after_max=%d", reset_after_max));
    void'($value$plusargs("reset_hold_min=%d", reset_hold_min));
    void'($value$plusargs("reset_hold_max=%d", reset_hold_max));
    if ($test$plusargs("no_reset_poke")) reset_poke = 0;

    void'($value$plusargs("flip_pm=%d", flip_pm));
    flip_all_rams = $test$plusargs("flip_all_rams");
    flip_in_turn = $test$plusargs("flip_in_turn");
    void'($value$plusargs("apb_pm=%d", apb_pm));
    void'($value$plusargs("apb_irq_pct=%d", apb_irq_pct));
    void'($value$plusargs("apb_close_wait=%d", apb_close_wait));
    void'($value$plusargs("apb_write=%s", apb_write));
    void'($value$plusargs("apb_init=%s", apb_init));
    void'($value$plusargs("apb_expect=%s", apb_expect));
    apb_expect_irq_fall = $test$plusargs("apb_expect_irq_fall");
    void'($value$plusargs("data_flip_period=%d", data_flip_period));

    void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("watchdog_max=%d", watchdog_max));
    void'($value$plusargs("redirect_limit=%d", redirect_limit));
    void'($value$plusargs("min_rate_milli=%d", min_rate_milli));
    void'($value$plusargs("error_limit=%d", error_limit));
    void'($value$plusargs("verbose=%d", verbose));
  endfunction

  function bit translated();
    return priv != PRIV_M && satp_mode != SATP_BARE;
  endfunction

  function bit needs_boot_stub();
    return priv != PRIV_M;
  endfunction

  function bit [63:0] phys_offset();
    return translated() ? 64'(phys_offset_gb) << 30 : 64'h0;
  endfunction

  function bit in_alt_image(bit [63:0] pc);
    return alt_pages != 0 && pc >= alt_base && pc < alt_base + (64'(alt_pages) << PAGE_OFF_W);
  endfunction

  function bit in_alt_va(bit [63:0] va);
    return alt_pages != 0 && va >= alt_va && va < alt_va + (64'(alt_pages) << PAGE_OFF_W);
  endfunction

  // Address at which the front end fetches the traced instruction at pc.
  function bit [63:0] fetch_va(bit [63:0] pc);
    return in_alt_image(pc) ? pc - alt_base + alt_va : pc + va_offset;
  endfunction

  // An address that fetch can reach: bits 63:48 zero in bare translation,
  // copies of bit 47 under Sv48 and of bit 38 under Sv39.
  function bit fits(bit [63:0] va);
    if (!translated()) return va[63:VA_W] == '0;
    if (satp_mode == SATP_SV39) return va[63:38] == '0 || va[63:38] == '1;
    return va[63:VA_W-1] == '0 || va[63:VA_W-1] == '1;
  endfunction

  function wh_satp_t satp(int unsigned space = asid);
    wh_satp_t value;
    value.mode = satp_mode;
    value.asid = ASID_W'(space);
    value.ppn  = SATP_PPN_W'(64'h0_0001_0000);
    return value;
  endfunction
endclass

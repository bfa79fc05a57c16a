// Builds the models for one test, plants its faults, and restores them all
// when the system is reset.
class wh_tb_env;
  wh_tb_options options;
  wh_tb_random random;
  wh_tb_memory memory;
  wh_tb_stream stream;
  wh_tb_axi axi;
  wh_tb_walker walker;
  wh_tb_apb apb;
  wh_tb_check check;
  wh_tb_backend backend;

  bit [LINE_BYTES*8-1:0] initial_lines[wh_tb_memory::line_index_t];
  wh_tb_walker::leaf_t initial_leaves[bit [63:0]];
  bit [1:0] initial_errors[wh_tb_axi::line_index_t];
  int unsigned setup_errors;

  function new();
    options = new();
    options.read_plusargs();
    random = new(64'(options.seed));
    memory = new();
    stream = new(options, memory);
    axi = new(options, random, memory);
    walker = new(options, random);
    apb = new(options, random, axi);
    check = new(options, walker, axi);
  endfunction

  function void fail(string text);
    fail_as("setup", text);
  endfunction

  function void fail_as(string check, string text);
    setup_errors++;
    $error("%s: %s", check, text);
  endfunction

  function bit build(wh_cfg_t cfg);
    apb.configure(cfg);
    if (!memory.load_hex(
            options.hex_path, 64'(stream.program_pa(wh_tb_memory::image_base(options.info_path)))
        )) begin
      fail($sformatf("cannot read image %s", options.hex_path));
      return 0;
    end
    if (!stream.load_trace(options.trace_path) || !check.load()) begin
      fail($sformatf("cannot read trace %s", options.trace_path));
      return 0;
    end
    foreach (check.trace.pc[i]) check.trace.pc[i] = VA_W'(options.fetch_va(64'(check.trace.pc[i])));
    while (check.trace.pc.size() > stream.traced()) begin
      void'(check.trace.pc.pop_back());
      void'(check.trace.bits.pop_back());
    end
    if (options.alt_pages != 0 && !options.translated()) begin
      fail("a second address space needs a translated mode");
    end
    if (options.translated()) build_page_tables();
    stream.write_stubs();
    stream.check_image();
    if (stream.image_mismatches != 0) begin
      fail($sformatf("%0d trace parcels differ from the image", stream.image_mismatches));
    end
    stream.build_initial();
    plant_faults();
    initial_lines = memory.lines;
    initial_leaves = walker.leaves;
    initial_errors = axi.error_lines;
    backend = new(options, random, memory, stream, walker, axi, check, cfg.ftq_entries);
    backend.restart();
    $display("setup: %s, %0d instructions, %0s, priv %0d, %0d pages, %0d error lines",
             options.case_name, stream.trace.size(), options.mode_name, options.priv,
             walker.leaves.size(), axi.error_lines.size());
    return 1;
  endfunction

  // The whole system restarts with the program and the planted faults.
  function void restart();
    memory.lines = initial_lines;
    walker.leaves = initial_leaves;
    axi.error_lines = initial_errors;
    axi.reset();
    walker.reset();
    apb.reset();
    check.restart();
    backend.restart();
  endfunction

  // PAGE TABLES
  function void build_page_tables();
    bit [63:0] page;
    bit [63:0] last_page = '1;
    int unsigned total = options.page_4k_weight + options.page_2m_weight + options.page_1g_weight;

    // pages on both sides of a crossing instruction stay apart for its fault
    if (options.fault_split) begin
      foreach (stream.trace[i]) begin
        if (stream.trace[i].len == 4 && stream.trace[i].pc[PAGE_OFF_W-1:0] == 12'hffe) begin
          walker.map(VA_W'(stream.trace[i].pc), 0);
          walker.map(VA_W'(stream.trace[i].pc + 2), 0);
        end
      end
    end

    foreach (memory.lines[index]) begin
      page = ((64'(index) << LINE_OFF_W) - options.phys_offset()) >> PAGE_OFF_W;
      if (page == last_page) continue;
      last_page = page;
      begin
        int unsigned pick = random.below(total == 0 ? 1 : total);
        int unsigned level = 0;
        if (pick >= options.page_4k_weight) level = 1;
        if (pick >= options.page_4k_weight + options.page_2m_weight) level = 2;
        // shifted code keeps to 4 KB pages, since its offset need not be
        // aligned to a superpage
        if (options.va_offset != 0) level = 0;
        walker.map_in(options.asid, VA_W'((page << PAGE_OFF_W) + options.va_offset), level,
                      (page << PAGE_OFF_W) + options.phys_offset());
      end
    end

    // The second address space maps every page as the first does, but for
    // the pages at alt_va, which hold the image from alt_base.
    if (options.alt_pages != 0) begin
      for (int unsigned n = 0; n < options.alt_pages; n++) begin
        bit [63:0] offset = 64'(n) << PAGE_OFF_W;
        walker.map_in(options.alt_asid, VA_W'(options.alt_va + offset), 0,
                      options.alt_base + offset + options.phys_offset());
      end
      foreach (memory.lines[index]) begin
        bit [63:0] page_va = ((64'(index) << LINE_OFF_W) - options.phys_offset()) & ~64'hfff;
        if (options.in_alt_va(page_va)) continue;
        walker.map_in(options.alt_asid, VA_W'(page_va), 0, page_va + options.phys_offset());
      end
    end
  endfunction

  // PLANTED FAULTS
  function void plant_faults();
    bit [63:0] code_pages[$];
    bit [63:0] code_lines[$];
    bit seen_page[bit [63:0]];
    bit seen_line[bit [63:0]];
    foreach (stream.trace[i]) begin
      bit [63:0] page = stream.trace[i].pc >> PAGE_OFF_W;
      bit [63:0] line = 64'(stream.program_pa(stream.trace[i].image_pc)) >> LINE_OFF_W;
      if (stream.trace[i].kind != ENTRY_TRACE) continue;
      if (!seen_page.exists(page)) begin
        seen_page[page] = 1;
        code_pages.push_back(page);
      end
      if (!seen_line.exists(line)) begin
        seen_line[line] = 1;
        code_lines.push_back(line);
      end
    end

    if ((options.fault_pages != 0 || options.fault_split) && !options.translated()) begin
      fail("page faults need a translated mode");
    end
    if (options.refault_split && (!options.fault_split || options.trap_direct)) begin
      fail("+refault_split needs +fault_split and the trap stub");
    end
    if (options.translated()) begin
      for (int unsigned n = 0; n < options.fault_pages && code_pages.size() != 0; n++) begin
        int unsigned pick = random.below(code_pages.size());
        void'(walker.set_fault(VA_W'(code_pages[pick] << PAGE_OFF_W), pick_fault()));
        code_pages.delete(pick);
      end
      if (options.fault_split) begin
        int unsigned planted = 0;
        foreach (stream.trace[i]) begin
          if (stream.trace[i].len == 4 && stream.trace[i].pc[PAGE_OFF_W-1:0] == 12'hffe) begin
            if (walker.set_fault(VA_W'(stream.trace[i].pc + 2), pick_fault())) planted++;
          end
        end
        if (planted == 0) fail("no 32-bit instruction crosses a page in this program");
      end
    end

    for (int unsigned n = 0; n < options.axi_err_lines && code_lines.size() != 0; n++) begin
      int unsigned pick = random.below(code_lines.size());
      axi.mark_error(PA_W'(code_lines[pick] << LINE_OFF_W));
      code_lines.delete(pick);
    end
    // Lines near the code that hold none of its instructions, which only
    // wrong-path fetches, run-ahead and prefetches reach.
    if (options.axi_err_gap != 0) begin
      bit [63:0] first_line = '1;
      int unsigned planted = 0;
      foreach (seen_line[line]) if (line < first_line) first_line = line;
      for (
          bit [63:0] line = first_line + 1;
          planted < options.axi_err_gap && line < first_line + 4096;
          line++
      ) begin
        if (seen_line.exists(line)) continue;
        axi.mark_error(PA_W'(line << LINE_OFF_W));
        planted++;
      end
    end
    if (options.axi_err_split) begin
      int unsigned planted = 0;
      foreach (stream.trace[i]) begin
        if (stream.trace[i].len == 4 && stream.trace[i].pc[LINE_OFF_W-1:0] == 6'h3e) begin
          axi.mark_error(stream.program_pa(stream.trace[i].image_pc + 2));
          planted++;
        end
      end
      if (planted == 0) fail("no 32-bit instruction crosses a line in this program");
    end
  endfunction

  function wh_tb_walker::fault_e pick_fault();
    wh_tb_walker::fault_e kinds[$];
    kinds.push_back(wh_tb_walker::FAULT_INVALID);
    if (options.fault_perm) begin
      kinds.push_back(wh_tb_walker::FAULT_NO_EXECUTE);
      kinds.push_back(wh_tb_walker::FAULT_NOT_ACCESSED);
      kinds.push_back(wh_tb_walker::FAULT_WRONG_USER);
      kinds.push_back(wh_tb_walker::FAULT_MISALIGNED);
    end
    if (options.fault_access) kinds.push_back(wh_tb_walker::FAULT_ACCESS);
    return kinds[random.below(kinds.size())];
  endfunction

  function int unsigned errors();
    return port_failures + setup_errors + axi.errors + walker.errors + apb.total_errors()
           + check.total_errors()
           + (backend == null ? 0 : backend.errors);
  endfunction
endclass

// Models for the I-cache unit testbench: memory, translation, AXI subordinate, block stream.
package wh_icache_tb_pkg;
  import wh_pkg::*;

  localparam int unsigned PAGE = 4096;

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  // Contents are a hash of the byte address and the line's version, so no
  // storage is needed. A version changes only with FENCE.I.
  class mem_model;
    int unsigned epoch[longint unsigned];
    bit err_enable;
    int unsigned err_every;
    bit forced_err[longint unsigned];

    function new();
      err_enable = 0;
      err_every  = 61;
    endfunction

    function int unsigned line_epoch(longint unsigned line);
      if (epoch.exists(line)) begin
        return epoch[line];
      end
      return 0;
    endfunction

    function void store(longint unsigned line);
      epoch[line] = line_epoch(line) + 1;
    endfunction

    function logic [7:0] byte_at(longint unsigned pa, int unsigned ep);
      longint unsigned h;
      h = (pa ^ (longint'(ep) << 44)) * 64'h9E3779B97F4A7C15;
      h = h ^ (h >> 29);
      return h[7:0] ^ h[39:32];
    endfunction

    function logic [7:0] read_byte(longint unsigned pa);
      return byte_at(pa, line_epoch(pa >> 6));
    endfunction

    function logic [255:0] half(longint unsigned line, int unsigned upper, int unsigned ep);
      logic [255:0] d;
      for (int i = 0; i < 32; i++) begin
        d[i*8+:8] = byte_at((line << 6) + 64'(upper * 32 + i), ep);
      end
      return d;
    endfunction

    // Lines that answer with SLVERR, picked by a hash of the line address.
    function bit err_line(longint unsigned line);
      longint unsigned h;
      if (forced_err.exists(line)) begin
        return 1;
      end
      if (!err_enable) begin
        return 0;
      end
      h = (line * 64'hC2B2AE3D27D4EB4F) >> 17;
      return (h % err_every) == 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // TRANSLATION
  // ---------------------------------------------------------------------------
  // A small set of resident pages, one walk at a time with a random delay,
  // fixed faulting pages. The mapping flips low PPN bits, so VA[12] and PA[12]
  // differ on half the pages.
  class tlb_model;
    bit identity;
    longint unsigned ppn_xor;
    int unsigned capacity;
    int unsigned walk_min;
    int unsigned walk_max;
    bit resident[longint unsigned];
    bit fault_page[longint unsigned];
    bit walk_busy;
    longint unsigned walk_vpn;
    int unsigned walk_left;
    int unsigned walks;

    function new();
      identity = 0;
      ppn_xor = 64'h135;
      capacity = 12;
      walk_min = 3;
      walk_max = 25;
      walk_busy = 0;
      walks = 0;
    endfunction

    function longint unsigned pa_of(longint unsigned va);
      longint unsigned vpn;
      vpn = va >> 12;
      if (identity) begin
        return va;
      end
      return ((vpn ^ ppn_xor) << 12) | (va & 64'hFFF);
    endfunction

    function void tick();
      if (walk_busy) begin
        if (walk_left > 0) begin
          walk_left--;
        end else begin
          walk_busy = 0;
          if (resident.num() >= capacity) begin
            longint unsigned victim;
            void'(resident.first(victim));
            resident.delete(victim);
          end
          resident[walk_vpn] = 1;
        end
      end
    endfunction

    function wh_xlate_t lookup(longint unsigned va, bit hi_fault, bit demand);
      wh_xlate_t r;
      longint unsigned vpn;
      r   = '0;
      vpn = va >> 12;
      if (hi_fault) begin
        r.hit   = 1;
        r.fault = 1;
        r.cause = EXC_INSTR_ACCESS;
      end else if (identity || resident.exists(vpn)) begin
        r.hit = 1;
        if (fault_page.exists(vpn)) begin
          r.fault = 1;
          r.cause = EXC_INSTR_PAGE;
        end else begin
          r.pa = PA_W'(pa_of(va));
        end
      end else begin
        r.miss = 1;
        if (demand && !walk_busy) begin
          walk_busy = 1;
          walk_vpn  = vpn;
          walk_left = $urandom_range(walk_max, walk_min);
          walks++;
        end
      end
      return r;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // AXI SUBORDINATE
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned id;
    longint unsigned line;
    int unsigned ep;
    int unsigned beats;
    longint unsigned ready_at;
    bit err;
  } txn_t;

  typedef struct {
    int unsigned id;
    longint unsigned line;
  } ar_rec_t;

  class axi_model;
    txn_t            txns                                                                    [$];
    int unsigned     lat_min;
    int unsigned     lat_max;
    int unsigned     p_arready;  // percent
    int unsigned     p_rvalid;  // percent of cycles a ready beat is offered
    bit              hold_all;
    bit              open_line[longint unsigned];  // lines that answer while hold_all is set
    int unsigned     beat_gap;  // cycles from a first beat until its second may follow
    ar_rec_t         ar_log                                                                  [$];
    bit              in_order;  // oldest ready transaction first, beats not interleaved
    longint unsigned ar_count;
    int unsigned     ar_per_line[longint unsigned];

    function new();
      lat_min   = 2;
      lat_max   = 40;
      p_arready = 80;
      p_rvalid  = 85;
      hold_all  = 0;
      beat_gap  = 0;
      in_order  = 0;
      ar_count  = 0;
    endfunction

    function bit line_outstanding(longint unsigned line);
      foreach (txns[i]) begin
        if (txns[i].line == line) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // ID of the burst outstanding for a line, or -1
    function int line_id(longint unsigned line);
      foreach (txns[i]) begin
        if (txns[i].line == line) begin
          return int'(txns[i].id);
        end
      end
      return -1;
    endfunction

    function bit id_outstanding(int unsigned id);
      foreach (txns[i]) begin
        if (txns[i].id == id) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // Data is taken when the request is accepted.
    function void accept(int unsigned id, longint unsigned line, mem_model mem,
                         longint unsigned now);
      txn_t t;
      ar_rec_t a;
      t.id = id;
      t.line = line;
      t.ep = mem.line_epoch(line);
      t.beats = 0;
      t.ready_at = now + 64'($urandom_range(lat_max, lat_min));
      t.err = mem.err_line(line);
      txns.push_back(t);
      a.id   = id;
      a.line = line;
      ar_log.push_back(a);
      ar_count++;
      if (ar_per_line.exists(line)) begin
        ar_per_line[line]++;
      end else begin
        ar_per_line[line] = 1;
      end
    endfunction

    // Picks any ready transaction, so beats of different IDs interleave.
    function bit pick(longint unsigned now, output int unsigned idx);
      int unsigned cand[$];
      if ((hold_all && open_line.num() == 0) || $urandom_range(99, 0) >= p_rvalid) begin
        return 0;
      end
      foreach (txns[i]) begin
        if (txns[i].ready_at <= now && (!hold_all || open_line.exists(txns[i].line))) begin
          cand.push_back(i);
        end
      end
      if (cand.size() == 0) begin
        return 0;
      end
      if (in_order) begin
        idx = cand[0];
        foreach (cand[i]) begin
          if (txns[cand[i]].beats > 0) begin
            idx = cand[i];
          end
        end
        return 1;
      end
      idx = cand[$urandom_range(cand.size()-1, 0)];
      return 1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // BLOCK STREAM
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned start;
    int unsigned len;
    bit hi_fault;
    // Prediction fields, carried through unchanged
    bit taken;
    int unsigned cfi_off;
    int unsigned cfi_kind;
    longint unsigned target;
    bit br_valid;
    int unsigned br_off;
  } blk_t;

  function automatic wh_block_t to_block(blk_t b);
    wh_block_t o;
    o = '0;
    o.start = VA_W'(b.start);
    o.len = BLOCK_OFF_W'(b.len);
    o.hi_fault = b.hi_fault;
    o.taken = b.taken;
    o.cfi_off = BLOCK_OFF_W'(b.cfi_off);
    o.cfi_kind = wh_cfi_e'(b.cfi_kind);
    o.target = VA_W'(b.target);
    o.br_valid = b.br_valid;
    o.br_off = BLOCK_OFF_W'(b.br_off);
    return o;
  endfunction

  // Random prediction fields for a block of the given length
  function automatic void predict(ref blk_t b);
    b.taken = $urandom_range(1, 0);
    b.cfi_off = b.len >= 2 ? 2 * $urandom_range((b.len - 2) / 2, 0) : 0;
    b.cfi_kind = b.taken ? $urandom_range(7, 1) : 0;
    b.target = b.taken ? 64'h8000_0000 + 64'($urandom_range(32'hFFFF, 0) * 2) : 0;
    b.br_valid = $urandom_range(1, 0);
    b.br_off = b.br_valid ? 2 * $urandom_range(b.len / 2, 0) : 0;
  endfunction

  class ftq_model;
    int unsigned     entries;
    int unsigned     fetch_bytes;
    blk_t            blk[int unsigned];
    wh_ftq_ptr_t     fetch_ptr;  // next block offered
    wh_ftq_ptr_t     deliver_ptr;  // next packet expected
    wh_ftq_ptr_t     write_ptr;  // next block to generate
    longint unsigned next_start;
    longint unsigned region_base;
    int unsigned     region_bytes;
    int unsigned     p_jump;
    int unsigned     p_hi_fault;
    longint unsigned entry_points                         [$];
    blk_t            script                               [$];
    bit              scripted;

    function new(int unsigned entries_i, int unsigned fetch_bytes_i);
      entries = entries_i;
      fetch_bytes = fetch_bytes_i;
      fetch_ptr = '0;
      deliver_ptr = '0;
      write_ptr = '0;
      region_base = 64'h8000_0000;
      p_jump = 12;
      p_hi_fault = 0;
      scripted = 0;
      set_region(256 * 1024);
    endfunction

    function void set_region(int unsigned bytes);
      region_bytes = bytes;
      next_start   = region_base;
      entry_points.delete();
      for (int i = 0; i < 48; i++) begin
        entry_points.push_back(region_base + 64'($urandom_range(region_bytes / 2 - 1, 0) * 2));
      end
    endfunction

    function wh_ftq_ptr_t inc(wh_ftq_ptr_t p);
      wh_ftq_ptr_t n;
      n = p;
      if (32'(p[FTQ_IDX_W-1:0]) == entries - 1) begin
        n[FTQ_IDX_W-1:0] = '0;
        n[FTQ_IDX_W] = ~p[FTQ_IDX_W];
      end else begin
        n[FTQ_IDX_W-1:0] = p[FTQ_IDX_W-1:0] + 1'b1;
      end
      return n;
    endfunction

    function int unsigned distance(wh_ftq_ptr_t older, wh_ftq_ptr_t younger);
      int unsigned a;
      int unsigned b;
      a = 32'(older[FTQ_IDX_W-1:0]);
      b = 32'(younger[FTQ_IDX_W-1:0]);
      if (older[FTQ_IDX_W] == younger[FTQ_IDX_W]) begin
        return b - a;
      end
      return b + entries - a;
    endfunction

    function void redirect();
      next_start = entry_points[$urandom_range(entry_points.size()-1, 0)];
    endfunction

    // Generates the block at write_ptr. A block never crosses a page.
    function bit generate_next(int unsigned window);
      blk_t b;
      int unsigned room;
      if (distance(deliver_ptr, write_ptr) >= window) begin
        return 0;
      end
      if (scripted) begin
        if (script.size() == 0) begin
          return 0;
        end
        b = script.pop_front();
      end else begin
        if ($urandom_range(99, 0) < p_jump) begin
          redirect();
        end
        b.start = next_start;
        b.len   = 2 * $urandom_range(fetch_bytes / 2, 1);
        if ($urandom_range(9, 0) == 0) begin
          b.len = fetch_bytes + 2;
        end
        room = PAGE - 32'(b.start % PAGE);
        if (b.len > room) begin
          b.len = room;
        end
        b.hi_fault = $urandom_range(99, 0) < p_hi_fault;
        predict(b);
      end
      blk[32'(write_ptr)] = b;
      next_start = b.start + 64'(b.len);
      if (next_start >= region_base + 64'(region_bytes)) begin
        next_start = region_base;
      end
      write_ptr = inc(write_ptr);
      return 1;
    endfunction

    function bit older(wh_ftq_ptr_t a, wh_ftq_ptr_t b);
      return ftq_older(a, b);
    endfunction

    // Partial flush from p on: p and younger are fetched again. In the
    // random test the blocks from p on are predicted anew, keeping p's start.
    function void flush_from(wh_ftq_ptr_t p);
      fetch_ptr = p;
      if (!scripted && p != write_ptr) begin
        write_ptr  = p;
        next_start = blk[32'(p)].start;
      end
      if (older(p, deliver_ptr)) begin
        deliver_ptr = p;
      end
    endfunction

    // BPU override of entry k: k keeps its start and takes a new length and
    // prediction, younger entries are dropped and k is not fetched again.
    function void apply_override(wh_ftq_ptr_t k, blk_t b);
      wh_ftq_ptr_t next;
      next = inc(k);
      blk[32'(k)] = b;
      if (!older(fetch_ptr, next)) begin
        fetch_ptr = next;
      end
      write_ptr  = next;
      next_start = b.start + 64'(b.len);
      if (next_start >= region_base + 64'(region_bytes)) begin
        next_start = region_base;
      end
    endfunction

    // A new length for block k, at most the window plus two and inside its
    // page; a longer one crosses into the next line when it can.
    function blk_t new_length(wh_ftq_ptr_t k, bit longer);
      blk_t b;
      int unsigned room;
      int unsigned max_len;
      int unsigned off;
      b = blk[32'(k)];
      off = 32'(b.start % 64);
      room = PAGE - 32'(b.start % PAGE);
      max_len = fetch_bytes + 2;
      if (max_len > room) begin
        max_len = room;
      end
      if (longer) begin
        b.len = max_len;
        if (off + b.len <= 64 && 64 - off + 2 <= max_len) begin
          b.len = 2 * $urandom_range(max_len / 2, (64 - off) / 2 + 1);
        end
      end else begin
        b.len = 2 * $urandom_range(max_len / 2, 1);
      end
      predict(b);
      return b;
    endfunction

    function void flush_all();
      deliver_ptr = write_ptr;
      fetch_ptr   = write_ptr;
      redirect();
    endfunction
  endclass

endpackage

// Entry formats, metadata and checkpoint layouts of the branch prediction unit.
package wh_bpu_pkg;
  import wh_pkg::*;

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned PARCEL_W = 5;  // parcel offsets and lengths within a block
  localparam int unsigned TGT_LO_W = 20;  // target[20:1] kept in a slot
  localparam int unsigned TGT_UP_LSB = TGT_LO_W + 1;
  localparam int unsigned TGT_UP_W = VA_W - TGT_UP_LSB;
  localparam int unsigned REGION_N = 8;
  localparam int unsigned REGION_W = 3;
  localparam int unsigned BTB_TAG_W = 20;
  localparam int unsigned UBTB_TAG_W = VA_W - 1;
  localparam int unsigned MAX_BTB_WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned PATH_W = 16;
  localparam int unsigned PATH_SRC_W = 4;  // target address bits folded in per taken transfer
  localparam int unsigned GH_PTR_W = 9;  // history buffer of 512 bits
  localparam int unsigned MAX_HIST_BITS = 5;  // reapplied and predicted bits in one cycle
  localparam int unsigned PAGE_PARCELS = 2048;
  localparam int unsigned LIMIT_W = 12;  // parcel counts up to a whole page

  // ---------------------------------------------------------------------------
  // ENTRIES
  // ---------------------------------------------------------------------------
  // Upper target bits relative to the upper bits of the block start. Direct
  // transfers reach at most 1 MB, so only indirect jumps use the region table.
  typedef enum logic [1:0] {
    TC_SAME  = 2'd0,
    TC_PLUS  = 2'd1,
    TC_MINUS = 2'd2,
    TC_FAR   = 2'd3
  } wh_bpu_tcode_e;

  typedef struct packed {
    logic valid;
    logic [PARCEL_W-1:0] off;  // first parcel of the transfer
    wh_cfi_e kind;
    logic rvc;
    logic dir;  // conditional predicted taken
    wh_bpu_tcode_e code;
    logic [TGT_LO_W-1:0] lo;
    logic [REGION_W-1:0] region;  // region table row when code is TC_FAR
  } wh_bpu_slot_t;

  // Slot 0 holds a conditional branch only, slot 1 any transfer after it.
  typedef struct packed {
    logic [PARCEL_W-1:0] fall;  // fall-through length in parcels
    wh_bpu_slot_t [1:0]  slot;
  } wh_bpu_entry_t;

  typedef struct packed {
    logic valid;
    logic [BTB_TAG_W-1:0] tag;
    wh_bpu_entry_t entry;
  } wh_bpu_btb_word_t;

  // ---------------------------------------------------------------------------
  // DIRECTION AND INDIRECT PREDICTORS
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_TAGE_TABLES = 6;
  localparam int unsigned MAX_ITTAGE_TABLES = 4;
  localparam int unsigned FOLDS_N = MAX_TAGE_TABLES + MAX_ITTAGE_TABLES;
  localparam int unsigned FOLD_IDX_W = 10;  // widest table index
  localparam int unsigned PRED_TAG_W = 9;
  localparam int unsigned PROV_W = 3;  // provider table plus one, zero for none
  localparam int unsigned TAGE_CTR_W = 3;
  localparam int unsigned BIM_CTR_W = 2;
  localparam int unsigned CONF_W = 2;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned USE_ALT_W = 4;
  localparam int unsigned AGE_PERIOD_W = 11;  // epoch advances every 2,048 records
  localparam int unsigned TGT_W = VA_W - 1;  // target[47:1]
  localparam int unsigned BIM_BANKS = 2;
  localparam int unsigned MAX_BIM_IDX_W = 13;

  typedef struct packed {
    logic [FOLD_IDX_W-1:0] idx;
    logic [PRED_TAG_W-1:0] tag_a;
    logic [PRED_TAG_W-2:0] tag_b;
  } wh_bpu_fold_t;

  // Folds 0 to 5 serve the TAGE tables, 6 to 9 the ITTAGE tables.
  typedef wh_bpu_fold_t [FOLDS_N-1:0] wh_bpu_folds_t;

  // History bits that leave each table's window as a block's bits enter.
  typedef logic [FOLDS_N-1:0][MAX_HIST_BITS-1:0] wh_bpu_outs_t;

  typedef struct packed {
    logic valid;
    logic [PRED_TAG_W-1:0] tag;
    logic [TAGE_CTR_W-1:0] ctr;
    logic u;
    logic [EPOCH_W-1:0] epoch;
  } wh_tage_row_t;

  typedef struct packed {
    logic valid;
    logic [PRED_TAG_W-1:0] tag;
    logic [TGT_W-1:0] target;
    logic [CONF_W-1:0] conf;
    logic u;
    logic [EPOCH_W-1:0] epoch;
  } wh_ittage_row_t;

  typedef logic [1:0][BIM_CTR_W-1:0] wh_bim_row_t;

  typedef struct packed {
    logic [PROV_W-1:0] prov;
    logic [TAGE_CTR_W-1:0] prov_ctr;
    logic prov_u;  // as stored, before aging
    logic [EPOCH_W-1:0] prov_epoch;
    logic alt_dir;
    logic dir;  // final direction
    logic [MAX_TAGE_TABLES-1:0] useful;  // aged usefulness of each table's row
    logic [BIM_CTR_W-1:0] bim_ctr;
  } wh_tage_slot_meta_t;

  typedef struct packed {
    logic bim_read;
    logic [MAX_BIM_IDX_W-1:0] bim_idx;
    logic tage_read;
    logic [MAX_TAGE_TABLES-1:0][FOLD_IDX_W-1:0] idx;
    logic [MAX_TAGE_TABLES-1:0][PRED_TAG_W-1:0] tag;
    wh_tage_slot_meta_t [1:0] slot;
  } wh_tage_meta_t;

  typedef struct packed {
    logic read;
    logic [PROV_W-1:0] prov;
    logic [CONF_W-1:0] prov_conf;
    logic prov_u;
    logic [EPOCH_W-1:0] prov_epoch;
    logic [TGT_W-1:0] prov_target;
    logic [MAX_ITTAGE_TABLES-1:0] useful;
    logic [MAX_ITTAGE_TABLES-1:0][FOLD_IDX_W-1:0] idx;
    logic [MAX_ITTAGE_TABLES-1:0][PRED_TAG_W-1:0] tag;
  } wh_ittage_meta_t;

  // Table writes of one training record.
  typedef struct packed {
    logic bim_we;
    logic [MAX_BIM_IDX_W-1:0] bim_idx;
    wh_bim_row_t bim_row;
    logic [MAX_TAGE_TABLES-1:0][1:0] tage_we;
    logic [MAX_TAGE_TABLES-1:0][FOLD_IDX_W-1:0] tage_idx;
    wh_tage_row_t [MAX_TAGE_TABLES-1:0][1:0] tage_row;
    logic [MAX_ITTAGE_TABLES-1:0] ittage_we;
    logic [MAX_ITTAGE_TABLES-1:0][FOLD_IDX_W-1:0] ittage_idx;
    wh_ittage_row_t [MAX_ITTAGE_TABLES-1:0] ittage_row;
  } wh_pred_wr_t;

  // ---------------------------------------------------------------------------
  // PER-BLOCK STATE KEPT BY THE FTQ
  // ---------------------------------------------------------------------------
  typedef struct packed {
    wh_tage_meta_t tage;
    wh_ittage_meta_t ittage;
    logic btb_read;  // the main BTB was looked up for this block
    logic btb_hit;
    logic [WAY_W-1:0] btb_way;
    logic [WAY_W-1:0] btb_alloc_way;
    logic btb_dup;  // a second way matched, which training clears
    logic [WAY_W-1:0] btb_dup_way;
    wh_bpu_entry_t btb_entry;  // main BTB entry as read
  } wh_bpu_meta_t;

  // Conditional branches a block was predicted to hold.
  typedef struct packed {
    logic [1:0] valid;
    logic [1:0][PARCEL_W-1:0] off;
  } wh_bpu_conds_t;

  // History before the block, plus the conditional branches the block was
  // predicted to hold, so that a redirect inside it can replay them.
  typedef struct packed {
    wh_ras_ckpt_t ras;
    wh_bpu_folds_t folds;
    wh_bpu_outs_t outs;
    logic [GH_PTR_W-1:0] gh_ptr;
    logic [PATH_W-1:0] path;
    wh_bpu_conds_t conds;
  } wh_bpu_ckpt_t;

  // History effect of one predicted block.
  typedef struct packed {
    logic [1:0] n;  // conditional branches, oldest in bits[0]
    logic [1:0] bits;
    logic taken;
    logic [PATH_SRC_W-1:0] cfi_lo;  // address bits of the taken transfer
  } wh_bpu_hupd_t;


  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // History length of fold f: TAGE tables first, then the ITTAGE tables.
  function automatic int unsigned fold_len(input int unsigned tage_tables, input int unsigned f);
    int unsigned large_len[  MAX_TAGE_TABLES] = '{16, 28, 48, 84, 147, 256};
    int unsigned small_len[  MAX_TAGE_TABLES] = '{16, 40, 102, 256, 256, 256};
    int unsigned ind_len  [MAX_ITTAGE_TABLES] = '{16, 28, 48, 84};
    if (f >= MAX_TAGE_TABLES) return ind_len[f-MAX_TAGE_TABLES];
    return (tage_tables > 4) ? large_len[f] : small_len[f];
  endfunction

  // Shift by two and fold in the low address bits of a taken transfer. A
  // transfer leaves the path after eight more, so a repeating program repeats
  // its ITTAGE indices.
  // The two oldest bits leave the path.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PATH_W-1:0] path_next(input logic [PATH_W-1:0] path,
                                                  input logic [PATH_SRC_W-1:0] src);
    return {path[PATH_W-3:0], 2'b00} ^ PATH_W'(src);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Limits of a block and the carries on its start, worked out a stage ahead
  // of the block formers that use them
  typedef struct packed {
    logic [LIMIT_W-1:0] room;  // parcels left in the page, 1 to 2048
    logic [LIMIT_W-1:0] window;  // the smaller of room and the fetch window
    logic [TGT_UP_W-1:0] upper_plus;  // upper start bits of a near target, one up
    logic [TGT_UP_W-1:0] upper_minus;
    logic [VA_W-PAGE_OFF_W-1:0] next_page;  // page number of a fall-through past the page
  } wh_bpu_limits_t;

  // Bit 0 of the start is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wh_bpu_limits_t limits_of(input logic [VA_W-1:0] start,
                                               input int unsigned window_parcels);
    wh_bpu_limits_t l;
    l.room = LIMIT_W'(PAGE_PARCELS) - LIMIT_W'(start[PAGE_OFF_W-1:1]);
    l.window = (l.room < LIMIT_W'(window_parcels)) ? l.room : LIMIT_W'(window_parcels);
    l.upper_plus = start[VA_W-1:TGT_UP_LSB] + TGT_UP_W'(1);
    l.upper_minus = start[VA_W-1:TGT_UP_LSB] - TGT_UP_W'(1);
    l.next_page = start[VA_W-1:PAGE_OFF_W] + (VA_W - PAGE_OFF_W)'(1);
    return l;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The last page below the end of the address space: the top bare page, or
  // the top page of the lower half under Sv39 and Sv48. Only the page
  // number of the start counts.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic last_page_of(input logic [VA_W-1:0] start, input logic xlate);
    if (xlate) begin
      return start[VA_W-1:PAGE_OFF_W] == {1'b0, {(VA_W - PAGE_OFF_W - 1) {1'b1}}};
    end
    return start[VA_W-1:PAGE_OFF_W] == '1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // P1 BLOCK SHAPE
  // ---------------------------------------------------------------------------
  // The fields of a uBTB hit's block that depend on its start and entry
  // alone. The uBTB forms them when the entry is written, because its key is
  // the whole start, and P1 then only selects them.
  typedef struct packed {
    logic [BLOCK_OFF_W-1:0] len;
    logic taken;
    logic [BLOCK_OFF_W-1:0] cfi_off;
    wh_cfi_e cfi_kind;
    logic br_valid;
    logic [BLOCK_OFF_W-1:0] br_off;
    logic ret_taken;  // slot 1 is a taken return
  } wh_bpu_shape_t;

endpackage

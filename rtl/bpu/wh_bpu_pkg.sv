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
  // PER-BLOCK STATE KEPT BY THE FTQ
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic btb_read;  // the main BTB was looked up for this block
    logic btb_hit;
    logic [WAY_W-1:0] btb_way;
    logic [WAY_W-1:0] btb_alloc_way;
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
  // Rotate by two and fold in the low address bits of a taken transfer.
  function automatic logic [PATH_W-1:0] path_next(input logic [PATH_W-1:0] path,
                                                  input logic [PATH_SRC_W-1:0] src);
    return {path[PATH_W-3:0], path[PATH_W-1:PATH_W-2]} ^ PATH_W'(src);
  endfunction

endpackage

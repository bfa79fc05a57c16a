// Register map of the front end and the settings the testbench wrote to it.
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_BUILD = 12'h004;
localparam bit [11:0] REG_CTRL = 12'h010;
localparam bit [11:0] REG_WD_LIMIT = 12'h014;
localparam bit [11:0] REG_UC_ENTER = 12'h018;
localparam bit [11:0] REG_PF_CAP = 12'h01c;
localparam bit [11:0] REG_THR_WINDOW = 12'h020;
localparam bit [11:0] REG_THR_LEVEL = 12'h024;
localparam bit [11:0] REG_CGP_LOOKAHEAD = 12'h028;
localparam bit [11:0] REG_ERR_STATUS = 12'h040;
localparam bit [11:0] REG_ERR_CMD = 12'h044;
localparam bit [11:0] REG_ERR_DROPPED = 12'h048;
localparam bit [11:0] REG_ERR_INFO = 12'h050;
localparam bit [11:0] REG_ERR_ADDR_LO = 12'h054;
localparam bit [11:0] REG_ERR_ADDR_HI = 12'h058;
localparam bit [11:0] REG_CNT_CLEAR = 12'h080;
localparam bit [11:0] REG_CNT_BASE = 12'h100;

localparam bit [31:0] REG_ID_VALUE = 32'h5748_0100;
localparam int unsigned ERR_RECORDS = 4;
localparam int unsigned CNT_COUNT = 12;
localparam int unsigned CNT_UOPS_IC = 1;
localparam int unsigned CNT_UOPS_UC = 2;
localparam int unsigned CNT_DEMAND_MISSES = 3;
localparam int unsigned CNT_PF_DROPPED = 6;
localparam int unsigned CNT_MISPREDICTS = 7;
localparam int unsigned CNT_WATCHDOG = 9;
localparam int unsigned CNT_CGP_ISSUED = 10;
localparam int unsigned CNT_CGP_USED = 11;

// CTRL bits
localparam int unsigned CTRL_UC_EN = 0;
localparam int unsigned CTRL_CGP_EN = 1;
localparam int unsigned CTRL_PARITY_EN = 5;
localparam int unsigned CTRL_WD_EN = 6;
localparam int unsigned CTRL_IRQ_EN = 7;

// ERR_CMD bits
localparam int unsigned ERR_CMD_POP = 0;
localparam int unsigned ERR_CMD_CLEAR = 1;

typedef enum int {
  REG_UNMAPPED,
  REG_READ_ONLY,
  REG_READ_WRITE,
  REG_WRITE_ONLY
} wh_tb_reg_access_e;

class wh_tb_regs;
  bit [31:0] build_value;
  bit [ 7:0] pf_cap_max;

  // SETTINGS
  bit [ 8:0] ctrl;
  bit [15:0] wd_limit;
  bit [ 3:0] uc_enter;
  bit [ 7:0] pf_cap;
  bit [15:0] thr_window;
  bit [31:0] thr_level;
  bit [ 3:0] cgp_lookahead;

  function new(wh_cfg_t cfg);
    build_value = {
      8'h00, 8'(cfg.pf_mshr_cap), 4'(cfg.deliver_w), 4'(cfg.decode_w), 8'(cfg.fetch_bytes)
    };
    pf_cap_max = 8'(cfg.pf_mshr_cap);
    reset();
  endfunction

  function void reset();
    ctrl = 9'h1ff;
    wd_limit = 16'd1024;
    uc_enter = 4'd4;
    pf_cap = pf_cap_max;
    thr_window = 16'd256;
    thr_level = {16'd192, 16'd64};
    cgp_lookahead = 4'd8;
  endfunction

  static function bit [11:0] word(bit [11:0] offset);
    return {offset[11:2], 2'b00};
  endfunction

  static function bit is_counter(bit [11:0] offset);
    bit [11:0] address = word(offset);
    return address >= REG_CNT_BASE && address < REG_CNT_BASE + 12'(8 * CNT_COUNT);
  endfunction

  static function int unsigned counter_index(bit [11:0] offset);
    return int'(word(offset) - REG_CNT_BASE) / 8;
  endfunction

  static function wh_tb_reg_access_e access (bit [11:0] offset);
    case (word(
        offset
    ))
      REG_ID, REG_BUILD, REG_ERR_STATUS, REG_ERR_DROPPED, REG_ERR_INFO, REG_ERR_ADDR_LO,
          REG_ERR_ADDR_HI:
      return REG_READ_ONLY;
      REG_CTRL, REG_WD_LIMIT, REG_UC_ENTER, REG_PF_CAP, REG_THR_WINDOW, REG_THR_LEVEL,
          REG_CGP_LOOKAHEAD:
      return REG_READ_WRITE;
      REG_ERR_CMD, REG_CNT_CLEAR: return REG_WRITE_ONLY;
      default: ;
    endcase
    return is_counter(offset) ? REG_READ_ONLY : REG_UNMAPPED;
  endfunction

  static function string name(bit [11:0] offset);
    case (word(
        offset
    ))
      REG_ID: return "ID";
      REG_BUILD: return "BUILD";
      REG_CTRL: return "CTRL";
      REG_WD_LIMIT: return "WD_LIMIT";
      REG_UC_ENTER: return "UC_ENTER";
      REG_PF_CAP: return "PF_CAP";
      REG_THR_WINDOW: return "THR_WINDOW";
      REG_THR_LEVEL: return "THR_LEVEL";
      REG_CGP_LOOKAHEAD: return "CGP_LOOKAHEAD";
      REG_ERR_STATUS: return "ERR_STATUS";
      REG_ERR_CMD: return "ERR_CMD";
      REG_ERR_DROPPED: return "ERR_DROPPED";
      REG_ERR_INFO: return "ERR_INFO";
      REG_ERR_ADDR_LO: return "ERR_ADDR_LO";
      REG_ERR_ADDR_HI: return "ERR_ADDR_HI";
      REG_CNT_CLEAR: return "CNT_CLEAR";
      default: ;
    endcase
    if (is_counter(offset)) begin
      return $sformatf("CNT_%0d_%s", counter_index(offset), offset[2] ? "HI" : "LO");
    end
    return $sformatf("unmapped %h", word(offset));
  endfunction

  // Offset of a setting by its lower-case name, for the plusargs.
  static function bit lookup(string text, output bit [11:0] offset);
    offset = '0;
    case (text)
      "ctrl": offset = REG_CTRL;
      "wd_limit": offset = REG_WD_LIMIT;
      "uc_enter": offset = REG_UC_ENTER;
      "pf_cap": offset = REG_PF_CAP;
      "thr_window": offset = REG_THR_WINDOW;
      "thr_level": offset = REG_THR_LEVEL;
      "cgp_lookahead": offset = REG_CGP_LOOKAHEAD;
      "err_cmd": offset = REG_ERR_CMD;
      "cnt_clear": offset = REG_CNT_CLEAR;
      default: return 0;
    endcase
    return 1;
  endfunction

  static function bit [31:0] lanes(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] value = old;
    for (int unsigned lane = 0; lane < 4; lane++) begin
      if (strb[lane]) value[8*lane+:8] = data[8*lane+:8];
    end
    return value;
  endfunction

  function bit [31:0] setting(bit [11:0] offset);
    case (word(
        offset
    ))
      REG_CTRL: return 32'(ctrl);
      REG_WD_LIMIT: return 32'(wd_limit);
      REG_UC_ENTER: return 32'(uc_enter);
      REG_PF_CAP: return 32'(pf_cap);
      REG_THR_WINDOW: return 32'(thr_window);
      REG_THR_LEVEL: return thr_level;
      REG_CGP_LOOKAHEAD: return 32'(cgp_lookahead);
      default: return '0;
    endcase
  endfunction

  // A write to a setting, at the edge that ends its access phase.
  function void write(bit [11:0] offset, bit [31:0] data, bit [3:0] strb);
    bit [31:0] value = lanes(setting(offset), data, strb);
    case (word(
        offset
    ))
      REG_CTRL: ctrl = value[8:0];
      REG_WD_LIMIT: wd_limit = value[15:0];
      REG_UC_ENTER: uc_enter = value[3:0];
      REG_PF_CAP: if (strb[0]) pf_cap = data[7:0] < pf_cap_max ? data[7:0] : pf_cap_max;
      REG_THR_WINDOW: thr_window = value[15:0];
      REG_THR_LEVEL: thr_level = value;
      REG_CGP_LOOKAHEAD: cgp_lookahead = value[3:0];
      default: ;
    endcase
  endfunction

  function bit irq_enabled();
    return ctrl[CTRL_IRQ_EN];
  endfunction
endclass

// Words of a comma-separated plusarg value.
function automatic void wh_tb_split(string text, ref string words[$]);
  string word = "";
  words.delete();
  for (int i = 0; i < text.len(); i++) begin
    if (text[i] == ",") begin
      if (word.len() != 0) words.push_back(word);
      word = "";
    end else begin
      word = {word, string'(text[i])};
    end
  end
  if (word.len() != 0) words.push_back(word);
endfunction

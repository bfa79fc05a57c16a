`ifdef WH_BUILD_SMALL
localparam int unsigned RAM_COUNT = 27;
`else
localparam int unsigned RAM_COUNT = 47;
`endif

function automatic string ram_path(int unsigned which);
`ifdef WH_BUILD_SMALL
  case (which)
    0: return "u_dut.u_bpu.u_btb.g_way[0].u_ram";
    1: return "u_dut.u_bpu.u_btb.g_way[1].u_ram";
    2: return "u_dut.u_bpu.u_btb.g_way[2].u_ram";
    3: return "u_dut.u_bpu.u_btb.g_way[3].u_ram";
    4: return "u_dut.u_ftq.u_meta.gen_bank[0].u_ram";
    5: return "u_dut.u_ftq.u_meta.gen_bank[1].u_ram";
    6: return "u_dut.u_ftq.u_pd_ram";
    7: return "u_dut.u_icache.u_tags.g_way[0].u_even";
    8: return "u_dut.u_icache.u_tags.g_way[0].u_odd";
    9: return "u_dut.u_icache.u_tags.g_way[0].u_probe";
    10: return "u_dut.u_icache.u_tags.g_way[1].u_even";
    11: return "u_dut.u_icache.u_tags.g_way[1].u_odd";
    12: return "u_dut.u_icache.u_tags.g_way[1].u_probe";
    13: return "u_dut.u_icache.u_tags.g_way[2].u_even";
    14: return "u_dut.u_icache.u_tags.g_way[2].u_odd";
    15: return "u_dut.u_icache.u_tags.g_way[2].u_probe";
    16: return "u_dut.u_icache.u_tags.g_way[3].u_even";
    17: return "u_dut.u_icache.u_tags.g_way[3].u_odd";
    18: return "u_dut.u_icache.u_tags.g_way[3].u_probe";
    19: return "u_dut.u_icache.u_data.g_way[0].u_lo";
    20: return "u_dut.u_icache.u_data.g_way[0].u_hi";
    21: return "u_dut.u_icache.u_data.g_way[1].u_lo";
    22: return "u_dut.u_icache.u_data.g_way[1].u_hi";
    23: return "u_dut.u_icache.u_data.g_way[2].u_lo";
    24: return "u_dut.u_icache.u_data.g_way[2].u_hi";
    25: return "u_dut.u_icache.u_data.g_way[3].u_lo";
    26: return "u_dut.u_icache.u_data.g_way[3].u_hi";
    default: return "";
  endcase
`else
  case (which)
    0: return "u_dut.u_bpu.u_btb.g_way[0].u_ram";
    1: return "u_dut.u_bpu.u_btb.g_way[1].u_ram";
    2: return "u_dut.u_bpu.u_btb.g_way[2].u_ram";
    3: return "u_dut.u_bpu.u_btb.g_way[3].u_ram";
    4: return "u_dut.u_ftq.u_meta.gen_bank[0].u_ram";
    5: return "u_dut.u_ftq.u_meta.gen_bank[1].u_ram";
    6: return "u_dut.u_ftq.u_pd_ram";
    7: return "u_dut.u_icache.u_tags.g_way[0].u_even";
    8: return "u_dut.u_icache.u_tags.g_way[0].u_odd";
    9: return "u_dut.u_icache.u_tags.g_way[0].u_probe";
    10: return "u_dut.u_icache.u_tags.g_way[1].u_even";
    11: return "u_dut.u_icache.u_tags.g_way[1].u_odd";
    12: return "u_dut.u_icache.u_tags.g_way[1].u_probe";
    13: return "u_dut.u_icache.u_tags.g_way[2].u_even";
    14: return "u_dut.u_icache.u_tags.g_way[2].u_odd";
    15: return "u_dut.u_icache.u_tags.g_way[2].u_probe";
    16: return "u_dut.u_icache.u_tags.g_way[3].u_even";
    17: return "u_dut.u_icache.u_tags.g_way[3].u_odd";
    18: return "u_dut.u_icache.u_tags.g_way[3].u_probe";
    19: return "u_dut.u_icache.u_tags.g_way[4].u_even";
    20: return "u_dut.u_icache.u_tags.g_way[4].u_odd";
    21: return "u_dut.u_icache.u_tags.g_way[4].u_probe";
    22: return "u_dut.u_icache.u_tags.g_way[5].u_even";
    23: return "u_dut.u_icache.u_tags.g_way[5].u_odd";
    24: return "u_dut.u_icache.u_tags.g_way[5].u_probe";
    25: return "u_dut.u_icache.u_tags.g_way[6].u_even";
    26: return "u_dut.u_icache.u_tags.g_way[6].u_odd";
    27: return "u_dut.u_icache.u_tags.g_way[6].u_probe";
    28: return "u_dut.u_icache.u_tags.g_way[7].u_even";
    29: return "u_dut.u_icache.u_tags.g_way[7].u_odd";
    30: return "u_dut.u_icache.u_tags.g_way[7].u_probe";
    31: return "u_dut.u_icache.u_data.g_way[0].u_lo";
    32: return "u_dut.u_icache.u_data.g_way[0].u_hi";
    33: return "u_dut.u_icache.u_data.g_way[1].u_lo";
    34: return "u_dut.u_icache.u_data.g_way[1].u_hi";
    35: return "u_dut.u_icache.u_data.g_way[2].u_lo";
    36: return "u_dut.u_icache.u_data.g_way[2].u_hi";
    37: return "u_dut.u_icache.u_data.g_way[3].u_lo";
    38: return "u_dut.u_icache.u_data.g_way[3].u_hi";
    39: return "u_dut.u_icache.u_data.g_way[4].u_lo";
    40: return "u_dut.u_icache.u_data.g_way[4].u_hi";
    41: return "u_dut.u_icache.u_data.g_way[5].u_lo";
    42: return "u_dut.u_icache.u_data.g_way[5].u_hi";
    43: return "u_dut.u_icache.u_data.g_way[6].u_lo";
    44: return "u_dut.u_icache.u_data.g_way[6].u_hi";
    45: return "u_dut.u_icache.u_data.g_way[7].u_lo";
    46: return "u_dut.u_icache.u_data.g_way[7].u_hi";
    default: return "";
  endcase
`endif
endfunction

// +flip_ram=TEXT limits the flips to the RAMs whose path holds TEXT.
function automatic bit ram_chosen(int unsigned which);
  string only;
  string path;
  if (!$value$plusargs("flip_ram=%s", only)) return 1;
  path = ram_path(which);
  for (int start = 0; start + only.len() <= path.len(); start++) begin
    if (path.substr(start, start + only.len() - 1) == only) return 1;
  end
  return 0;
endfunction

task automatic ram_flip(int unsigned which, int unsigned row, int unsigned bit_index);
  if (!ram_chosen(which)) return;
`ifdef WH_BUILD_SMALL
  case (which)
    0: u_dut.u_bpu.u_btb.g_way[0].u_ram.flip(row % 512, bit_index % 98);
    1: u_dut.u_bpu.u_btb.g_way[1].u_ram.flip(row % 512, bit_index % 98);
    2: u_dut.u_bpu.u_btb.g_way[2].u_ram.flip(row % 512, bit_index % 98);
    3: u_dut.u_bpu.u_btb.g_way[3].u_ram.flip(row % 512, bit_index % 98);
    4: u_dut.u_ftq.u_meta.gen_bank[0].u_ram.flip(row % 12, bit_index % 1088);
    5: u_dut.u_ftq.u_meta.gen_bank[1].u_ram.flip(row % 12, bit_index % 1088);
    6: u_dut.u_ftq.u_pd_ram.flip(row % 24, bit_index % 141);
    7: u_dut.u_icache.u_tags.g_way[0].u_even.flip(row % 64, bit_index % 37);
    8: u_dut.u_icache.u_tags.g_way[0].u_odd.flip(row % 64, bit_index % 37);
    9: u_dut.u_icache.u_tags.g_way[0].u_probe.flip(row % 128, bit_index % 37);
    10: u_dut.u_icache.u_tags.g_way[1].u_even.flip(row % 64, bit_index % 37);
    11: u_dut.u_icache.u_tags.g_way[1].u_odd.flip(row % 64, bit_index % 37);
    12: u_dut.u_icache.u_tags.g_way[1].u_probe.flip(row % 128, bit_index % 37);
    13: u_dut.u_icache.u_tags.g_way[2].u_even.flip(row % 64, bit_index % 37);
    14: u_dut.u_icache.u_tags.g_way[2].u_odd.flip(row % 64, bit_index % 37);
    15: u_dut.u_icache.u_tags.g_way[2].u_probe.flip(row % 128, bit_index % 37);
    16: u_dut.u_icache.u_tags.g_way[3].u_even.flip(row % 64, bit_index % 37);
    17: u_dut.u_icache.u_tags.g_way[3].u_odd.flip(row % 64, bit_index % 37);
    18: u_dut.u_icache.u_tags.g_way[3].u_probe.flip(row % 128, bit_index % 37);
    19: u_dut.u_icache.u_data.g_way[0].u_lo.flip(row % 128, bit_index % 264);
    20: u_dut.u_icache.u_data.g_way[0].u_hi.flip(row % 128, bit_index % 264);
    21: u_dut.u_icache.u_data.g_way[1].u_lo.flip(row % 128, bit_index % 264);
    22: u_dut.u_icache.u_data.g_way[1].u_hi.flip(row % 128, bit_index % 264);
    23: u_dut.u_icache.u_data.g_way[2].u_lo.flip(row % 128, bit_index % 264);
    24: u_dut.u_icache.u_data.g_way[2].u_hi.flip(row % 128, bit_index % 264);
    25: u_dut.u_icache.u_data.g_way[3].u_lo.flip(row % 128, bit_index % 264);
    26: u_dut.u_icache.u_data.g_way[3].u_hi.flip(row % 128, bit_index % 264);
    default: ;
  endcase
`else
  case (which)
    0: u_dut.u_bpu.u_btb.g_way[0].u_ram.flip(row % 2048, bit_index % 98);
    1: u_dut.u_bpu.u_btb.g_way[1].u_ram.flip(row % 2048, bit_index % 98);
    2: u_dut.u_bpu.u_btb.g_way[2].u_ram.flip(row % 2048, bit_index % 98);
    3: u_dut.u_bpu.u_btb.g_way[3].u_ram.flip(row % 2048, bit_index % 98);
    4: u_dut.u_ftq.u_meta.gen_bank[0].u_ram.flip(row % 24, bit_index % 1088);
    5: u_dut.u_ftq.u_meta.gen_bank[1].u_ram.flip(row % 24, bit_index % 1088);
    6: u_dut.u_ftq.u_pd_ram.flip(row % 48, bit_index % 141);
    7: u_dut.u_icache.u_tags.g_way[0].u_even.flip(row % 64, bit_index % 37);
    8: u_dut.u_icache.u_tags.g_way[0].u_odd.flip(row % 64, bit_index % 37);
    9: u_dut.u_icache.u_tags.g_way[0].u_probe.flip(row % 128, bit_index % 37);
    10: u_dut.u_icache.u_tags.g_way[1].u_even.flip(row % 64, bit_index % 37);
    11: u_dut.u_icache.u_tags.g_way[1].u_odd.flip(row % 64, bit_index % 37);
    12: u_dut.u_icache.u_tags.g_way[1].u_probe.flip(row % 128, bit_index % 37);
    13: u_dut.u_icache.u_tags.g_way[2].u_even.flip(row % 64, bit_index % 37);
    14: u_dut.u_icache.u_tags.g_way[2].u_odd.flip(row % 64, bit_index % 37);
    15: u_dut.u_icache.u_tags.g_way[2].u_probe.flip(row % 128, bit_index % 37);
    16: u_dut.u_icache.u_tags.g_way[3].u_even.flip(row % 64, bit_index % 37);
    17: u_dut.u_icache.u_tags.g_way[3].u_odd.flip(row % 64, bit_index % 37);
    18: u_dut.u_icache.u_tags.g_way[3].u_probe.flip(row % 128, bit_index % 37);
    19: u_dut.u_icache.u_tags.g_way[4].u_even.flip(row % 64, bit_index % 37);
    20: u_dut.u_icache.u_tags.g_way[4].u_odd.flip(row % 64, bit_index % 37);
    21: u_dut.u_icache.u_tags.g_way[4].u_probe.flip(row % 128, bit_index % 37);
    22: u_dut.u_icache.u_tags.g_way[5].u_even.flip(row % 64, bit_index % 37);
    23: u_dut.u_icache.u_tags.g_way[5].u_odd.flip(row % 64, bit_index % 37);
    24: u_dut.u_icache.u_tags.g_way[5].u_probe.flip(row % 128, bit_index % 37);
    25: u_dut.u_icache.u_tags.g_way[6].u_even.flip(row % 64, bit_index % 37);
    26: u_dut.u_icache.u_tags.g_way[6].u_odd.flip(row % 64, bit_index % 37);
    27: u_dut.u_icache.u_tags.g_way[6].u_probe.flip(row % 128, bit_index % 37);
    28: u_dut.u_icache.u_tags.g_way[7].u_even.flip(row % 64, bit_index % 37);
    29: u_dut.u_icache.u_tags.g_way[7].u_odd.flip(row % 64, bit_index % 37);
    30: u_dut.u_icache.u_tags.g_way[7].u_probe.flip(row % 128, bit_index % 37);
    31: u_dut.u_icache.u_data.g_way[0].u_lo.flip(row % 128, bit_index % 264);
    32: u_dut.u_icache.u_data.g_way[0].u_hi.flip(row % 128, bit_index % 264);
    33: u_dut.u_icache.u_data.g_way[1].u_lo.flip(row % 128, bit_index % 264);
    34: u_dut.u_icache.u_data.g_way[1].u_hi.flip(row % 128, bit_index % 264);
    35: u_dut.u_icache.u_data.g_way[2].u_lo.flip(row % 128, bit_index % 264);
    36: u_dut.u_icache.u_data.g_way[2].u_hi.flip(row % 128, bit_index % 264);
    37: u_dut.u_icache.u_data.g_way[3].u_lo.flip(row % 128, bit_index % 264);
    38: u_dut.u_icache.u_data.g_way[3].u_hi.flip(row % 128, bit_index % 264);
    39: u_dut.u_icache.u_data.g_way[4].u_lo.flip(row % 128, bit_index % 264);
    40: u_dut.u_icache.u_data.g_way[4].u_hi.flip(row % 128, bit_index % 264);
    41: u_dut.u_icache.u_data.g_way[5].u_lo.flip(row % 128, bit_index % 264);
    42: u_dut.u_icache.u_data.g_way[5].u_hi.flip(row % 128, bit_index % 264);
    43: u_dut.u_icache.u_data.g_way[6].u_lo.flip(row % 128, bit_index % 264);
    44: u_dut.u_icache.u_data.g_way[6].u_hi.flip(row % 128, bit_index % 264);
    45: u_dut.u_icache.u_data.g_way[7].u_lo.flip(row % 128, bit_index % 264);
    46: u_dut.u_icache.u_data.g_way[7].u_hi.flip(row % 128, bit_index % 264);
    default: ;
  endcase
`endif
endtask

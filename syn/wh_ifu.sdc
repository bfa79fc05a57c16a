# 400 MHz, ASAP7 time unit is the picosecond.
set clock_period 2500

# Clock insertion delay of the neighbouring flops. On the chip the flops on
# the far side of a port hang on the same balanced tree as the block's own,
# so port delays are taken from a virtual clock that arrives as late as that
# tree. Every unit uses one figure, 200 ps, because the units are each
# other's neighbours. It lies at the early end of the arrivals measured on the
# routed units at the slow corner (158 to 365 ps), where the RAM macros and
# the smaller units sit.
set clock_insertion 200

create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_port -period $clock_period

# The source latency stays after the clock tree is built. Before it, the
# block's own clock is given the same figure as ideal latency, which is
# replaced by the propagated tree, so that synthesis sees the port budgets
# as the layout will.
set_clock_latency -source $clock_insertion [get_clocks clk_port]
set_clock_latency $clock_insertion [get_clocks clk]

# Setup keeps room for skew and jitter. Hold takes less, because launch and
# capture share one edge and the routed clock tree is timed as built.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_port}]

# DESIGN
# Synthesis returns the design as an object, the timer and the router give
# its name.
set design [current_design]
if {![catch {get_name $design} name]} {
  set design $name
}

# PORT BUDGETS
# Every port is timed against the port clock at a crossing time, in ps after
# the edge: an input arrives then, and an output must be there by then. Both
# units of a boundary use the same crossing time, so their budgets add up to
# one period. Each side keeps its own setup uncertainty, which leaves 50 ps
# for the wire between them. A net with several readers crosses at one time
# for all of them.
#
# The crossing times below split each boundary by the needs of its two sides,
# measured from the port paths of every unit's synthesis in both builds. A
# port that the interface makes combinational through a unit (the flush and
# restart broadcast through recovery, the FTQ's write bypass, the I-cache's
# demand translation) gets the time left between the crossings on its two
# sides. Ports of a unit that are the front end's own ports, and every port
# of the whole design, leave 40% of the period to the far side. A unit port
# that is not listed crosses at half the period.
set outside_share [expr {0.4 * $clock_period}]
set default_crossing [expr {0.5 * $clock_period}]

# The reader covers hold. A driver's outputs may change from 50 ps before
# the port clock (output minimum +50 ps) and a reader takes its inputs as
# changing from then (input minimum -50 ps), so the margin of a boundary is
# counted once. Holding at the driver instead would need every output to
# stay past the 200 ps of port clock latency, while a unit's own tree
# reaches its flops about 100 ps after the edge at the fast corner.
set input_min -50
set output_min 50

set crossing {
  wh_aligner {
    flush 1130 fpkt 1620 fpkt_ready 990 fpkt_valid 1590 hi_tval 1040
    holds_parcel 1260 inst 620 inst_ready 1490 inst_valid 900 pd 800
    pd_ptr 600 pd_redirect 410 pd_redirect_valid 440 pd_valid 890 xlate_on 760
  }
  wh_bpu {
    call_pred 1050 call_pred_valid 890 ckpt_rd_data 380 ckpt_rd_valid 430
    flush 1130 ftq_ckpt 1050 ftq_meta 1040 ftq_meta_ptr 600 ftq_meta_valid 600
    ftq_ovr_block 620 ftq_ovr_ptr 420 ftq_ovr_valid 440 ftq_wr_block 1860
    ftq_wr_ptr 1130 ftq_wr_ready 1100 ftq_wr_valid 1210 ittage_en 380
    ras_act 680 ras_act_valid 1320 ras_caller_rd_frame 710
    ras_caller_rd_valid 1060 ras_caller_rsp 1040 ras_ckpt 1510 ras_ckpt_rd 470
    ras_ckpt_rd_valid 570 ras_full 1170 ras_full_stall 1600 ras_ovr_act 1670
    ras_ovr_ckpt 1650 ras_ovr_valid 1670 restart 1020 tage_en 380 train 870
    train_ready 760 train_valid 1440
  }
  wh_cgp {
    call_pred 1050 call_pred_valid 890 cgp_ev 1670 cgp_ready 1750 cgp_req 760
    cgp_valid 1020 enable 380 fence_i 1420 flush 1130 lookahead 380
    pf_cap 1230 pf_cap_setting 380 ras_rd_frame 650 ras_rd_valid 960
    ras_restore_alloc 1140 ras_restore_valid 1040 ras_rsp 630
    ras_rsp_valid 980 throttle_hi 380 throttle_lo 380 throttle_window 380
    train 870 train_ready 500 train_valid 1440
  }
  wh_decoder {
    flush 1130 inst 620 inst_ready 1490 inst_valid 900 uop 630 uop_ready 1220
    uop_valid 380
  }
  wh_ftq {
    ckpt 1050 ckpt_rd_data 380 ckpt_rd_valid 430 commit 1000 commit_valid 1000
    fetch_block 520 fetch_ptr 700 fetch_ready 1670 fetch_valid 1390 flush 1130
    full 1410 meta 1040 meta_ptr 600 meta_valid 600 ovr_block 620 ovr_ptr 420
    ovr_valid 440 owed 1100 pd 800 pd_ptr 620 pd_valid 890 ra_ready 1740
    ra_req 690 ra_valid 1390 restart 1020 train 870 train_ready 1440
    train_valid 850 wr_block 1860 wr_ptr 1130 wr_ready 1100 wr_valid 1210
  }
  wh_icache {
    cgp_ev 1670 cgp_ready 1750 cgp_req 760 cgp_valid 1020 demand_wait 1050
    err 1040 ev_demand_miss 1680 ev_pf_dropped 1040 ev_pf_issued 1500
    ev_pf_used 1670 fence_i 1420 fetch_block 520 fetch_ptr 700
    fetch_ready 1050 fetch_valid 1530 flush 1130 fpkt 1620 fpkt_ready 990
    fpkt_valid 1590 itlb_dm_req_hi_fault 1170 itlb_dm_req_va 970
    itlb_dm_req_valid 1660 itlb_dm_rsp 940 itlb_pf_req_va 1230
    itlb_pf_req_valid 1770 itlb_pf_rsp 810 itlb_walk_busy 610 m_axi_ar 960
    m_axi_arready 1000 m_axi_arvalid 870 m_axi_r 1000 m_axi_rready 860
    m_axi_rvalid 1000 ovr_block 620 ovr_ptr 420 ovr_valid 440 parity_en 380
    pf_cap 1230 priv 760 ra_ready 1740 ra_req 690 ra_valid 1390 uc_inval 1680
  }
  wh_itlb {
    dm_req_hi_fault 1530 dm_req_va 970 dm_req_valid 1660 dm_rsp 940
    flush_all 1130 pf_req_va 1230 pf_req_valid 1770 pf_rsp 810 priv 760
    satp 710 sfence 1230 walk_busy 610 walk_req 1010 walk_req_ready 1000
    walk_req_valid 900 walk_rsp 1000 walk_rsp_valid 1000
  }
  wh_ras {
    act 680 act_valid 1320 call_rd_frame 710 call_rd_valid 1060 call_rsp 1040
    ckpt 1510 ckpt_rd 470 ckpt_rd_valid 570 err 1050 ev_mismatch 1050
    full 1170 ovr_act 1670 ovr_ckpt 1650 ovr_valid 1670 ras_en 380
    restart 1020 train 870 train_ready 1440 train_valid 850 walk_rd_frame 650
    walk_rd_valid 960 walk_restore_alloc 1140 walk_restore_valid 1040
    walk_rsp 630 walk_rsp_valid 980
  }
  wh_recovery {
    aligner_holds_parcel 1260 boot_pc 1000 bpu_ovr_ptr 420 bpu_ovr_valid 440
    fence_i 1420 flush 1130 ftq_full 1410 ftq_owed 1100 hi_tval 1040
    ic_demand_wait 1050 itlb_walk_busy 610 pd_redirect 410
    pd_redirect_valid 440 priv 760 ras_full_stall 1600 redirect 1000
    redirect_valid 1000 restart 1020 satp 710 sfence 1230 uc_busy 1020
    uc_redirect 380 uc_redirect_taken 1590 uc_redirect_valid 610
    uc_refetch_off 760 uc_refetch_ptr 730 uc_refetch_valid 580
    uq_deliver_fire 1580 uq_room 990 uq_wr_fire 1700 uq_wr_last_end 1750
    uq_wr_last_ptr 1750 wd_en 380 wd_err 1530 wd_limit 380
  }
  wh_regs {
    apb_req 1000 apb_rsp 1360 err_in 1530 err_irq 850 perf 1750 settings 380
  }
  wh_uop_cache {
    busy 1020 err 1060 fence_i 1420 fetch_block 520 fetch_ptr 700
    fetch_ready 1670 fetch_valid 1390 flush 1130 ic_drop 1070
    ic_fetch_ready 1050 ic_fetch_valid 1530 ic_inval 1680 ic_uop 630
    ic_uop_valid 380 ic_wr_en 1220 itlb_own 820 itlb_req_hi_fault 1530
    itlb_req_va 720 itlb_req_valid 1510 itlb_rsp 940 ovr_block 620 ovr_ptr 420
    ovr_valid 440 parity_en 380 pd 800 pd_ptr 620 pd_valid 610 redirect 380
    redirect_taken 1590 redirect_valid 610 refetch_off 760 refetch_ptr 730
    refetch_valid 580 restart 1020 uc_en 380 uc_enter 380 uq_ready 430
    uq_wr_fire 1700 uq_wr_last_end 1750 uq_wr_last_ptr 1750 wr_uop 1280
    wr_valid 1260
  }
  wh_uop_queue {
    deliver_fire 1580 deliver_ready 1000 deliver_uop 1200 deliver_valid 960
    flush 1130 room 990 wr_fire 1700 wr_last_end 1750 wr_last_ptr 1750
    wr_ready 430 wr_uop 1280 wr_valid 1260 wr_written 1750
  }
}

set data_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -all -inline -not -exact $data_inputs [get_ports rst_n]]

if {[dict exists $crossing $design]} {
  set unit_crossing [dict get $crossing $design]
  set_input_delay -max $default_crossing -clock clk_port $data_inputs
  set_output_delay -max [expr {$clock_period - $default_crossing}] -clock clk_port \
    [all_outputs]
  dict for {port time} $unit_crossing {
    set bits [get_ports -quiet $port]
    if {[llength $bits] == 0} {
      continue
    }
    if {[get_property [lindex $bits 0] direction] eq "input"} {
      set_input_delay -max $time -clock clk_port $bits
    } else {
      set_output_delay -max [expr {$clock_period - $time}] -clock clk_port $bits
    }
  }
} else {
  set_input_delay -max $outside_share -clock clk_port $data_inputs
  set_output_delay -max $outside_share -clock clk_port [all_outputs]
}
set_input_delay -min $input_min -clock clk_port $data_inputs
set_output_delay -min $output_min -clock clk_port [all_outputs]

# RESET
# In a unit, rst_n is the synchronizer's output. It is timed like a data
# input, with 40% of the period for the synchronizer and the reset tree of
# the top level, so that recovery and removal are checked at every register
# and each unit leaves reset at the same edge. At the top, rst_n is the
# asynchronous reset into the synchronizer and is not timed.
if {[dict exists $crossing $design]} {
  set_input_delay -max $outside_share -clock clk_port [get_ports rst_n]
  set_input_delay -min $input_min -clock clk_port [get_ports rst_n]
} else {
  set_false_path -from [get_ports rst_n]
}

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

# A driver holds its outputs 50 ps past the edge, and a receiver counts on
# exactly that, so the hold margin of a boundary is counted once.
set input_min 50
set output_min -50

set crossing {
  wh_aligner {
    flush 1300 fpkt 1580 fpkt_ready 1010 fpkt_valid 1550 hi_tval 1000
    holds_parcel 1350 inst 620 inst_ready 1630 inst_valid 910 pd 800
    pd_ptr 600 pd_redirect 450 pd_redirect_valid 480 pd_valid 890 xlate_on 760
  }
  wh_bpu {
    call_pred 1010 call_pred_valid 1000 ckpt_rd_data 500 ckpt_rd_valid 380
    flush 1300 ftq_ckpt 1010 ftq_meta 1000 ftq_meta_ptr 600 ftq_meta_valid 600
    ftq_ovr_block 1250 ftq_ovr_ptr 890 ftq_ovr_valid 1010 ftq_wr_block 980
    ftq_wr_ptr 1560 ftq_wr_ready 1160 ftq_wr_valid 1330 ittage_en 380
    ras_act 1470 ras_act_valid 1510 ras_caller_rd_frame 710
    ras_caller_rd_valid 1040 ras_caller_rsp 1000 ras_ckpt 1510 ras_ckpt_rd 630
    ras_ckpt_rd_valid 510 ras_full 1100 ras_full_stall 1620 ras_ovr_act 1630
    ras_ovr_ckpt 1540 ras_ovr_valid 1630 restart 1140 tage_en 380 train 820
    train_ready 760 train_valid 1180
  }
  wh_cgp {
    call_pred 1010 call_pred_valid 1000 cgp_ev 1570 cgp_ready 1690 cgp_req 800
    cgp_valid 1040 enable 380 fence_i 1450 flush 1300 lookahead 380
    pf_cap 1170 pf_cap_setting 380 ras_rd_frame 650 ras_rd_valid 960
    ras_restore_alloc 1100 ras_restore_valid 1040 ras_rsp 630
    ras_rsp_valid 980 throttle_hi 380 throttle_lo 380 throttle_window 380
    train 820 train_ready 500 train_valid 1180
  }
  wh_decoder {
    flush 1300 inst 620 inst_ready 1630 inst_valid 910 uop 470 uop_ready 1380
    uop_valid 380
  }
  wh_ftq {
    ckpt 1010 ckpt_rd_data 500 ckpt_rd_valid 380 commit 1000 commit_valid 1000
    fetch_block 1090 fetch_ptr 700 fetch_ready 1780 fetch_valid 1490
    flush 1300 full 1390 meta 1000 meta_ptr 600 meta_valid 600 ovr_block 1250
    ovr_ptr 890 ovr_valid 1010 owed 1180 pd 800 pd_ptr 620 pd_valid 890
    ra_ready 1670 ra_req 1140 ra_valid 1490 restart 1140 train 820
    train_ready 1180 train_valid 1010 wr_block 980 wr_ptr 1560 wr_ready 1160
    wr_valid 1330
  }
  wh_icache {
    cgp_ev 1570 cgp_ready 1690 cgp_req 800 cgp_valid 1040 demand_wait 1050
    err 1000 ev_demand_miss 1640 ev_pf_dropped 1000 ev_pf_issued 1460
    ev_pf_used 1700 fence_i 1450 fetch_block 1090 fetch_ptr 700
    fetch_ready 1090 fetch_valid 1640 flush 1300 fpkt 1580 fpkt_ready 1010
    fpkt_valid 1550 itlb_dm_req_hi_fault 1510 itlb_dm_req_va 1240
    itlb_dm_req_valid 1770 itlb_dm_rsp 940 itlb_pf_req_va 1330
    itlb_pf_req_valid 1730 itlb_pf_rsp 810 itlb_walk_busy 630 m_axi_ar 960
    m_axi_arready 1000 m_axi_arvalid 870 m_axi_r 1000 m_axi_rready 860
    m_axi_rvalid 1000 ovr_block 1250 ovr_ptr 890 ovr_valid 1010 parity_en 380
    pf_cap 1170 priv 760 ra_ready 1670 ra_req 1140 ra_valid 1490 uc_inval 1380
  }
  wh_itlb {
    dm_req_hi_fault 1520 dm_req_va 1240 dm_req_valid 1790 dm_rsp 940
    flush_all 1300 pf_req_va 1330 pf_req_valid 1730 pf_rsp 810 priv 760
    satp 710 sfence 1310 walk_busy 630 walk_req 1000 walk_req_ready 1000
    walk_req_valid 900 walk_rsp 1000 walk_rsp_valid 1000
  }
  wh_ras {
    act 1470 act_valid 1510 call_rd_frame 710 call_rd_valid 1040 call_rsp 1000
    ckpt 1510 ckpt_rd 630 ckpt_rd_valid 510 err 1010 ev_mismatch 1010
    full 1100 ovr_act 1630 ovr_ckpt 1540 ovr_valid 1630 ras_en 380
    restart 1140 train 820 train_ready 1180 train_valid 1010 walk_rd_frame 650
    walk_rd_valid 960 walk_restore_alloc 1100 walk_restore_valid 1040
    walk_rsp 630 walk_rsp_valid 980
  }
  wh_recovery {
    aligner_holds_parcel 1350 boot_pc 1000 bpu_ovr_ptr 890 bpu_ovr_valid 1010
    fence_i 1450 flush 1300 ftq_full 1390 ftq_owed 1180 hi_tval 1000
    ic_demand_wait 1050 itlb_walk_busy 630 pd_redirect 450
    pd_redirect_valid 480 priv 760 ras_full_stall 1620 redirect 1000
    redirect_valid 1000 restart 1140 satp 710 sfence 1310 uc_busy 1100
    uc_redirect 680 uc_redirect_taken 1370 uc_redirect_valid 640
    uc_refetch_off 790 uc_refetch_ptr 730 uc_refetch_valid 720
    uq_deliver_fire 1660 uq_room 1060 uq_wr_fire 1690 uq_wr_last_end 1780
    uq_wr_last_ptr 1780 wd_en 380 wd_err 1480 wd_limit 380
  }
  wh_regs {
    apb_req 1000 apb_rsp 1360 err_in 1480 err_irq 850 perf 1780 settings 380
  }
  wh_uop_cache {
    busy 1100 err 1020 fence_i 1450 fetch_block 1090 fetch_ptr 700
    fetch_ready 1780 fetch_valid 1490 flush 1300 ic_drop 1140
    ic_fetch_ready 1090 ic_fetch_valid 1640 ic_inval 1380 ic_uop 470
    ic_uop_valid 380 ic_wr_en 1380 itlb_own 800 itlb_req_hi_fault 1520
    itlb_req_va 1240 itlb_req_valid 1790 itlb_rsp 940 ovr_block 1250
    ovr_ptr 890 ovr_valid 1010 parity_en 380 pd 800 pd_ptr 620 pd_valid 610
    redirect 680 redirect_taken 1370 redirect_valid 640 refetch_off 790
    refetch_ptr 730 refetch_valid 720 restart 1140 uc_en 380 uc_enter 380
    uq_ready 460 uq_wr_fire 1690 uq_wr_last_end 1780 uq_wr_last_ptr 1780
    wr_uop 1280 wr_valid 1360
  }
  wh_uop_queue {
    deliver_fire 1660 deliver_ready 1000 deliver_uop 1150 deliver_valid 960
    flush 1300 room 1060 wr_fire 1690 wr_last_end 1780 wr_last_ptr 1780
    wr_ready 460 wr_uop 1360 wr_valid 1380 wr_written 1780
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

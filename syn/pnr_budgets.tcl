# maximum delays of the ports on a path that crosses units within one cycle, in ps before the
# skew is added
# An input's figure is the time allotted before it, from the launching register through the
# driving unit and any glue, and an output's figure is the time allotted after it, through any
# glue and the receiving unit to its register. The two figures of a port pair add up to the
# period less the skew between the units. The entries are written by make pnr-paths,
# make vol-pnr-paths and make syn-pnr-paths (syn/pnr_paths.tcl) from the flow's synthesis of
# each block. The mode pair of shm/shm_cfg and shm/shm_age was renamed by hand from o_mode_flip
# and i_mode_flip with its figures kept, so that the other budgets stay those the layouts were
# measured with. make syn-pnr-paths-sip gives no budget to the runs of the proxy's SipHash
# engine, so they have no entry.
# The units of the proxy's flow table take their entries from make syn-pnr-paths-flow, and the
# ports that carry a port of shm_syn_flow keep that port's figure from make syn-pnr-paths.
# i_s8_insert_req of shm/shm_cfg replaces the store flag pair and was set by hand to shm/shm_bl's.
# The parts of the proxy's configuration unit take their entries from make syn-pnr-paths-cfg,
# which holds the ports of the parts on the nets of the ports of syn/shm_syn_cfg at that entry's
# figures, so syn/shm_syn_cfg stays as the source of those figures. o_apply of both commit halves
# drives nothing, because shm_syn_cfg_ctrl forms the apply itself, and was set to 0 by hand so that
# its feed-through from i_apply_ok is timed to the end of the cycle and not to the default.
proc shm_port_budgets {block unit} {
  switch -- $block/$unit {
    shm/shm_age {
      return {
        in  i_evt_count               840
        in  i_hdr_accept             1250
        in  i_mode_armed             2040
        in  i_scan_interval          1170
        in  i_sw_pending             1080
        in  i_window_ms              1070
        out o_ctx                     960
        out o_init_done              2120
        out o_inject                 1170
        out o_ms_tick                1090
        out o_scan_wait              1360
        out o_sw_take                1110
        out o_time_step              1010
        out o_window_end              570
      }
    }
    shm/shm_bl {
      return {
        in  i_bsalt_gen              1090
        in  i_s4                      650
        in  i_s8                      230
        in  i_s8_block_ms            1040
        in  i_s8_insert_req          2060
        in  i_s8_retry               2230
        in  i_sw_cmd                  860
        out o_s4_listed               690
        out o_s8_can_insert           940
        out o_s8_insert_done          460
        out o_s8_listed              1200
        out o_s9_rec_valid           1940
        out o_s9_sw_done             1700
        out o_s9_sw_resp             1550
      }
    }
    shm/shm_cfg {
      return {
        in  i_bank_inflight          1260
        in  i_evt_lost               1550
        in  i_hdr_accept             1450
        in  i_init_done               830
        in  i_ms_tick                1860
        in  i_rec_valid              1010
        in  i_s8_insert_req          2060
        in  i_scan_wait              1590
        in  i_sw_done                1470
        in  i_sw_resp                1640
        in  i_sw_take                1840
        in  i_time_step              1940
        in  i_window_end             2380
        out o_bank                   2180
        out o_bank_cfg               2130
        out o_bsalt_gen              1860
        out o_mode_armed              910
        out o_sw_cmd                 2090
        out o_sw_pending             1870
        out o_wsalt                  2090
      }
    }
    shm/shm_evt {
      return {
        in  i_rec_valid              1010
        out o_count                  2110
        out o_lost                   1400
      }
    }
    shm/shm_hash {
      return {
        in  i_wsalt                  1060
        out o_hash                    780
      }
    }
    shm/shm_sketch {
      return {
        in  i_s8_can_insert          2010
        in  i_s8_listed              1750
        in  i_s8_threshold            970
        in  i_sw_cmd                  860
        out o_s8_insert_req           890
        out o_s8_outcome              480
        out o_s8_retry                720
        out o_s9_sw_done             1640
        out o_s9_sw_resp             1520
      }
    }
    vol/shm_evt {
      return {
        in  i_rec                    1970
        in  i_rec_valid               950
        out o_count                  2220
        out o_lost                   1400
      }
    }
    vol/shm_vol_age {
      return {
        in  i_evt_count               730
        in  i_hdr_accept             1430
        in  i_mode_armed             1590
        in  i_sw_pending             1020
        out o_ctx                     830
        out o_init_done              2210
        out o_inject                  920
        out o_scan_wait              1120
        out o_sw_take                 880
        out o_time_step               890
        out o_window_end              730
      }
    }
    vol/shm_vol_cfg {
      return {
        in  i_bank_inflight          1190
        in  i_evt_lost               1550
        in  i_hdr_accept             1660
        in  i_init_done               740
        in  i_rec                    1970
        in  i_rec_valid               950
        in  i_scan_wait              1830
        in  i_sw_take                2070
        in  i_time_step              2060
        in  i_verdict_action         1410
        in  i_window_end             2220
        out o_bank_cfg               2460
        out o_mode_armed             1360
        out o_sw_pending             1930
      }
    }
    vol/shm_vol_cms {
      return {
        in  i_s7_threshold           1140
        in  i_s8                      610
        in  i_s8_listed              2440
        out o_s8_cross               1550
        out o_s9_estimate            1190
      }
    }
    vol/shm_vol_cost {
      return {
        in  i_s6_profiles             830
        in  i_s7_profiles             880
      }
    }
    vol/shm_vol_pol {
      return {
        in  i_s8                      240
        in  i_s8_cross               1400
        in  i_s8_detect_profile      1080
        in  i_s8_hold_ms              640
        in  i_s9_estimate            1760
        out o_s8_exceed               220
        out o_s8_listed               510
        out o_s8_outcome              230
        out o_s9_rec                  980
        out o_s9_rec_valid           2000
      }
    }
    syn/shm_axil_slave {
      return {
        out o_wr_req                 1700
      }
    }
    syn/shm_evt {
      return {
        in  i_rec                    1650
        in  i_rec_valid               780
        out o_count                  2540
        out o_lost                   1560
      }
    }
    syn/shm_syn_age {
      return {
        in  i_desc_ready             1300
        in  i_evt_count               410
        in  i_grace_start            1930
        in  i_scan_interval          1250
        in  i_slot_sec               1450
        in  i_sw_pending              850
        out o_ctx                     620
        out o_hdr_accept             1280
        out o_init_done              2280
        out o_item_valid              790
        out o_scan_wait              1090
        out o_sw_taken                770
        out o_time_step              1070
      }
    }
    syn/shm_syn_cfg {
      return {
        in  i_bank_inflight          1330
        in  i_evt_lost               1390
        in  i_hdr_accept             1670
        in  i_init_done               670
        in  i_rec_valid               780
        in  i_scan_wait              1860
        in  i_sw_taken               2180
        in  i_time_step              1880
        in  i_verdict_valid          1240
        out o_banks                  2590
        out o_grace_start            1020
        out o_scan_interval          1700
        out o_slot_sec               1500
        out o_sw_pending             2100
      }
    }
    syn/shm_syn_cfg_bank_high {
      return {
        in  i_apply_ok               2040
        in  i_stage                  1990
        out o_apply                     0
        out o_bank                   2590
      }
    }
    syn/shm_syn_cfg_bank_low {
      return {
        in  i_apply_ok               2040
        in  i_stage                  1990
        out o_apply                     0
        out o_bank                   2590
        out o_pending                2030
        out o_sel                    2630
      }
    }
    syn/shm_syn_cfg_count {
      return {
        in  i_evt_lost               1390
        in  i_hdr_accept             1670
        in  i_rec_valid               780
        in  i_scan_wait              1860
        in  i_time_step              1880
        in  i_verdict_valid          1240
      }
    }
    syn/shm_syn_cfg_ctrl {
      return {
        in  i_active_bank             320
        in  i_bank_inflight          1330
        in  i_commit_pending          920
        in  i_evt_lost               1390
        in  i_sw_taken               2180
        in  i_time_step              1880
        in  i_write_commit           1990
        out o_apply_ok                910
        out o_grace_start            1020
        out o_op_busy                2160
        out o_scan_interval          1700
        out o_slot_sec               1500
        out o_sw_pending             2100
      }
    }
    syn/shm_syn_cfg_regs {
      return {
        in  i_bank                    320
        in  i_commit_pending          920
        in  i_init_done               670
        in  i_op_busy                 790
        in  i_write_req              1250
        out o_write_commit            960
      }
    }
    syn/shm_syn_class {
      return {
        in  i_mss_table              1280
        in  i_port_inside            1040
        in  i_services                880
      }
    }
    syn/shm_syn_flow {
      return {
        in  i_close_ms                560
        in  i_handshake_ms            660
        in  i_idle_ms                 580
        out o_rec_tuple              1730
        out o_rec_valid              2170
      }
    }
    syn/shm_syn_flow_commit {
      return {
        in  i_cookie_ok               830
        in  i_cookie_same             830
        in  i_ctx                     750
        in  i_expiry_close           1360
        in  i_expiry_handshake       1320
        in  i_expiry_idle            1340
        in  i_forward                 510
        in  i_fp                     1350
        in  i_fwd_cookie_same         850
        in  i_fwd_fp_equal            480
        in  i_fwd_fresh               470
        in  i_fwd_live_close          410
        in  i_fwd_live_handshake      420
        in  i_fwd_live_idle           420
        in  i_fwd_offset             1260
        in  i_fwd_own                 470
        in  i_fwd_refresh_close       680
        in  i_fwd_refresh_idle        670
        in  i_fwd_row                 430
        in  i_info                    780
        in  i_live                    460
        in  i_match                   470
        in  i_offset                 1230
        in  i_overflow_seen          1270
        in  i_reads                   470
        in  i_refresh                 700
        in  i_row                     440
        in  i_set                    1330
        in  i_valid                   770
        out o_decision                570
        out o_fresh                   270
        out o_occupancy_dec           490
        out o_occupancy_inc           420
        out o_overflow                800
        out o_own                     300
        out o_rec                     190
        out o_rec_tuple               330
        out o_rec_valid               550
        out o_refused                 800
        out o_row                     250
        out o_sw_resp                 200
        out o_write                   410
      }
    }
    syn/shm_syn_flow_pipe {
      return {
        in  i_close_ms                560
        in  i_decision               2380
        in  i_handshake_ms            660
        in  i_idle_ms                 580
        in  i_occupancy_dec          2460
        in  i_occupancy_inc          2530
        in  i_overflow               2150
        in  i_rec                    2760
        in  i_rec_tuple              2620
        in  i_rec_valid              2400
        in  i_refused                2150
        in  i_s19_reads              1140
        in  i_s19_value              1670
        in  i_sw_resp                2750
        out o_rec_tuple              1730
        out o_rec_valid              2170
        out o_s19_hash               2280
        out o_s19_reads_any          1390
        out o_s20_cookie_ok          2120
        out o_s20_cookie_same        2120
        out o_s20_ctx                2200
        out o_s20_expiry_close       1590
        out o_s20_expiry_handshake   1630
        out o_s20_expiry_idle        1610
        out o_s20_fwd_cookie_same    2100
        out o_s20_fwd_live_close     2540
        out o_s20_fwd_live_handshake 2530
        out o_s20_fwd_live_idle      2530
        out o_s20_fwd_offset         1690
        out o_s20_fwd_refresh_close  2270
        out o_s20_fwd_refresh_idle   2280
        out o_s20_hash               1600
        out o_s20_info               2170
        out o_s20_offset             1720
        out o_s20_overflow_seen      1680
        out o_s20_valid              2180
      }
    }
    syn/shm_syn_flow_ram {
      return {
        in  i_rd_addr                1540
        in  i_wr_data                 430
        in  i_wr_en                  1470
      }
    }
    syn/shm_syn_flow_table {
      return {
        in  i_close_ms                560
        in  i_fresh                  2680
        in  i_idle_ms                 580
        in  i_own                    2650
        in  i_row                    2700
        in  i_s19_fp                  670
        in  i_s19_reads_any          1560
        in  i_s20_fp                 1350
        in  i_s20_valid               770
        in  i_write                  2540
        out o_rd_set                 1410
        out o_s19_reads              1810
        out o_s19_value              1280
        out o_s20_forward            2440
        out o_s20_fp_equal           2470
        out o_s20_live               2490
        out o_s20_match              2480
        out o_s20_reads              2480
        out o_s20_refresh            2250
        out o_s20_row                2510
        out o_s20_set                1620
        out o_s21_fresh              2480
        out o_s21_own                2480
        out o_wr_en                  1480
        out o_wr_row                 2520
      }
    }
    default {
      return {}
    }
  }
}

# maximum delays of the ports on a path that crosses units within one cycle, in ps before the
# skew is added
# An input's figure is the time allotted before it, from the launching register through the
# driving unit and any glue, and an output's figure is the time allotted after it, through any
# glue and the receiving unit to its register. The two figures of a port pair add up to the
# period less the skew between the units. The entries are written by make pnr-paths and
# make vol-pnr-paths (syn/pnr_paths.tcl) from the flow's synthesis of each block.
proc shm_port_budgets {block unit} {
  switch -- $block/$unit {
    shm/shm_age {
      return {
        in  i_evt_count               840
        in  i_hdr_accept             1250
        in  i_mode_flip              2040
        in  i_sw_pending             1080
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
        in  i_s8_insert_req          2060
        in  i_s8_retry               2230
        in  i_sw_cmd                  870
        out o_s4_listed               690
        out o_s8_can_insert           940
        out o_s8_insert_done          460
        out o_s8_listed              1200
        out o_s8_store                600
        out o_s9_rec_valid           1940
        out o_s9_sw_done             2670
      }
    }
    shm/shm_cfg {
      return {
        in  i_bank_inflight          1260
        in  i_bl_store               2350
        in  i_evt_lost               1550
        in  i_hdr_accept             1450
        in  i_ms_tick                1860
        in  i_scan_wait              1590
        in  i_sw_resp                1750
        in  i_sw_take                1840
        in  i_time_step              1940
        in  i_window_end             2380
        out o_bank_cfg               2620
        out o_bsalt_gen              1860
        out o_mode_flip               910
        out o_sw_cmd                 2080
        out o_sw_pending             1870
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
        in  i_wsalt                  1220
        out o_hash                    690
      }
    }
    shm/shm_sketch {
      return {
        in  i_s8_can_insert          2010
        in  i_s8_listed              1750
        in  i_s8_threshold            970
        out o_s8_insert_req           890
        out o_s8_outcome              480
        out o_s8_retry                720
      }
    }
    default {
      return {}
    }
  }
}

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
        in  i_hdr_accept             1330
        in  i_mode_flip              2070
        out o_init_done              2380
        out o_ms_tick                1160
        out o_scan_wait              1000
        out o_time_step               880
      }
    }
    shm/shm_bl {
      return {
        in  i_s4                      620
        in  i_s8_insert_req          2150
        in  i_s8_retry               2280
        out o_s4_listed               890
        out o_s8_can_insert          1050
        out o_s8_listed              1230
        out o_s8_store                600
        out o_s9_sw_done             2030
      }
    }
    shm/shm_cfg {
      return {
        in  i_bank_inflight           880
        in  i_bl_store               2350
        in  i_evt_lost               1490
        in  i_hdr_accept             1780
        in  i_ms_tick                1790
        in  i_scan_wait              1950
        in  i_sw_resp                2010
        in  i_time_step              2070
        out o_mode_flip               880
      }
    }
    shm/shm_evt {
      return {
        out o_lost                   1460
      }
    }
    shm/shm_hash {
      return {
        in  i_wsalt                   890
      }
    }
    shm/shm_sketch {
      return {
        in  i_s8_can_insert          1900
        in  i_s8_listed              1720
        out o_s8_insert_req           800
        out o_s8_retry                670
      }
    }
    default {
      return {}
    }
  }
}

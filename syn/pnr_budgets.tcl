# maximum delays of the ports on a path that crosses units within one cycle
# An input's figure is the driving unit's time from its register to the port, and an output's
# figure is the receiving unit's time from the port to its register. The two figures of a port
# pair add up to the period less the skew between the units.
proc shm_port_budgets {unit} {
  switch -- $unit {
    default {
      return {}
    }
  }
}

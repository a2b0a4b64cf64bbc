# Shamisen-SCD

Shamisen-SCD is an inline scan-detection stage for a 200GbE switch or
SmartNIC pipeline. It takes one parsed header per clock at 333 MHz, counts
the distinct destinations of each source in a two-way sketch of 16,384
128-bit bitmaps, blacklists a source that crosses a threshold in a 4,096-entry
table with timed release, and returns one in-order verdict per header at a
fixed latency of 11 cycles. Insert, release and overflow records go to a
collector, and software configures the block over AXI4-Lite.

```
               +------------------------------------------------------------+
 s_axis_desc ->| S0 accept | S1 key | S2 hash | S3-S4 blacklist read        |
  (352 bit)    |  shm_age  | shm_key| shm_hash|   shm_bl (2 copies + live)  |
 i_time_ns  -->|  ms clock, epoch,  |         | S5-S7 sketch read           |
               |  slot arbitration  |         |   shm_sketch (2 copies +    |
               |                    |         |   live regfile), popcount   |
               | S8 exact state, decisions (forwarding, pending-insert      |
               |    bypass)  S9 table writes, records -> shm_evt -> m_axis_event
               | S10 verdict encode  S11 verdict FIFO ------> m_axis_verdict |
 s_axi_cfg  <->| shm_cfg: registers, two banks, commit, salts, table ops    |
               +------------------------------------------------------------+
```

The specification is in `doc/specification.rst`, the ports and registers in
`doc/interface.rst`, the hashes in `doc/hashes.rst`, the test plan in
`doc/verification.rst` and the review findings in `doc/design_review.rst`.
Software uses `sw/shm_regs.h`.

## Features

- One header per clock with no stall while the verdict stream is ready.
- Key modes IPv4 /32 or /24 and IPv6 /64 or a /128 fold, chosen per header by
  its family. Counted field: destination address, port or both.
- Two-way sketch with epoch stamps (lazy window reset), admission rule for
  full sets, forwarding at every distance, popcount outside the loop stage.
- Four-way blacklist with a pending-insert bypass, refresh, replacement of
  expired entries, full-set overflow records and retry from reported slots.
- Scanner that releases expired entries and retires old sketch slots, with
  the overdue rule that makes stamp aliasing impossible.
- Atomic configuration commit over two banks, window salt staging, blacklist
  salt generations.
- Software insert, delete and read of both tables through free pipeline slots.
- 64-entry event FIFO taking four records per cycle, loss counter and sticky
  flag.

## Build and test

The test command is `make lint elab test` (CI runs `.ci/run`, which installs
the Python packages and calls it).

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full, layout and formal builds |
| `make elab` | Yosys with `read_slang` on the full design: no latch, loop, undriven or multiply driven net |
| `make test` | Unit testbenches, the model's hash self-check, and every top-level scenario against the Python model |

## Measured results

| Target | Requirement | Result | Measured by |
| --- | --- | --- | --- |
| Verdict latency | fixed, at most 14 cycles | 11 cycles | `make test` |

## Known issues

- Releases and software ops use free cycles only. At a sustained one header
  per clock they wait, so release within the scan period holds only when a
  free cycle comes at least once per scan interval.
- A key-mode change leaves entries stored under the old mode's key unmatched
  until they expire (second review case R4).

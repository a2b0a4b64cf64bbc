# Shamisen-SCD

Shamisen-SCD is an inline scan-detection stage for a 200GbE switch or
SmartNIC pipeline. It takes one parsed header per clock at 333 MHz, counts
the distinct destinations of each source in a two-way sketch of 16,384
128-bit bitmaps, blacklists a source that crosses a threshold in a
4,096-entry table with timed release, and returns one in-order verdict per
header at a fixed latency of 11 cycles. Insert, release and overflow records
go to a collector, and software configures the block over AXI4-Lite.

This is release 1.0. The ID register reads 0x53434410 (block "SCD", version
1.0).

The repository also holds the two companion blocks, the volumetric meter
(`shm_vol_top`, see Volumetric meter below) and the SYN-cookie proxy
(`shm_syn_top`, see SYN-cookie proxy below). Each block has its own package,
file list, top, documents, model and tests, and builds and tests without the
others' units. All three use one copy of the shared modules: the RAM wrappers and
macro models, the FIFO, the event FIFO, the AXI4-Lite slave, the bank commit
(`shm_bank_commit`), the millisecond time base, the remainder network with its generator
(`scripts/gen_hash_pkg.py`), the scan schedule (`shm_scan_sched`), the sweep
(`shm_sweep`) and the verdict output (`shm_verdict_out`). One file-driven
testbench (`dv/tb`) and one scenario runner serve every block, with the
block chosen by its file list.

```
                 S0        S1       S2        S3-S4            S5-S7            S8          S9       S10-S11
 s_axis_desc --> accept -> key --> hash --> blacklist read -> sketch read --> decide --> write --> verdict --> m_axis_verdict
 (352 bit)       shm_age   shm_key shm_hash  shm_bl           shm_sketch       exact       tables    encode,     (16 bit)
 i_time_ns  ---> ms clock,                   2 rows, each     live lookup,     state of    records   FIFO of 16
                 epoch,                      from 2 copies    registered copy  both tables    |
                 slot arbitration            + live flops     select, popcount (forwarding)   v
                    ^                                                                       shm_evt --> m_axis_event
 s_axi_cfg <-----> shm_cfg: registers, two configuration banks, commit, salts, table ops    64 deep      (128 bit)
```

The specification is in `doc/specification.rst`, the ports and registers in
`doc/interface.rst`, the hashes in `doc/hashes.rst`, the test plan in
`doc/verification.rst`, coverage in `doc/coverage.rst`, the proofs in
`doc/formal.rst`, synthesis in `doc/synthesis.rst` and the review findings in
`doc/design_review.rst`. Software uses `sw/shm_regs.h`.

## Features

- One header per clock with no stall while the verdict stream is ready, and
  a fixed verdict latency of 11 cycles.
- Key modes IPv4 /32 or /24 and IPv6 /64 or a /128 fold, chosen per header by
  its family. Counted field: destination address, port or both.
- Two-way sketch with epoch stamps (lazy window reset), forwarding at every
  distance and the popcount outside the loop stage. Every counted miss is
  admitted one time in eight, per source and destination, and a sweep of
  consecutive destinations is admitted within its first 31. A miss is also
  admitted when it matches the claim that the last refused source of its set
  left there, so a refused source tries again at its next header.
- Four-way blacklist with a pending-insert bypass, refresh, replacement of
  expired entries, overflow records, and a lookup under the other prefix mode
  so that a key-mode change releases nobody early. A source whose insert is
  refused stays blocked through its reported sketch slot, across windows and
  on every protocol, and is inserted when a way frees.
- Scanner that releases expired entries within one scan period plus 23
  cycles and retires old sketch slots, with the overdue rule that makes
  stamp aliasing impossible, and sketch-only scan ops when the event FIFO has
  no room.
- Atomic configuration commit over two banks, window salt staging, blacklist
  salt generations.
- Software insert, delete and read of both tables through free pipeline
  slots.
- 64-entry event FIFO taking four records per cycle, loss counter and sticky
  flag. Every counter and status field changes in a stated cycle.

## Volumetric meter

The volumetric meter (`shm_vol_top`) is the first companion block. It takes
the same descriptor, with the frame length in bits 335:320, counts the
traffic of every prefix in a four-row count-min sketch for each window, lists
a prefix whose estimate reaches a threshold in a 1,024-entry policer table,
and polices every listed prefix with a token bucket of its own. Software can
list, delist and read prefixes and read the sketch estimate of any key. The
meter is usable alone: it has its own package (`shm_vol_pkg`), file list
(`rtl/shm_vol.f`), documents and tests, and shares the RAM wrappers, FIFOs,
AXI4-Lite slave, time base and remainder network with the scan detector. Its
ID register reads 0x564F4C10 (block "VOL", version 1.0).

```
                 S0        S1        S2             S3-S4             S5-S7              S8           S9        S10-S11
 s_axis_desc --> accept -> key ---> hash -------> policer read --> sketch read ----> decide ----> write ---> verdict --> m_axis_verdict
 (352 bit)       shm_vol_  shm_vol_ shm_vol_hash  shm_vol_pol      shm_vol_cms        exact        tables     encode,     (16 bit)
 i_time_ns  ---> age:      key      4 row indexes 1 row from 2     4 rows, each       policer      records    FIFO of 16
                 ms clock, 72-bit   + policer set copies, early    2 copies + live    state, GCRA     |
                 ns clock, key,     shm_vol_cost: lookup           table, forwarding  test, inserts   v
                 epoch,    incr     cost, limit of                                    (forwarding)  shm_evt --> m_axis_event
                 slots              8 profiles, S2 to S7                                            64 deep     (128 bit)
 s_axi_cfg <---> shm_vol_cfg: registers, two configuration banks, commit, eight profiles, salts, policer and sketch ops
```

The specification is in `doc/vol_specification.rst`, the ports and registers
in `doc/vol_interface.rst`, the hashes in `doc/vol_hashes.rst`, the test plan
in `doc/vol_verification.rst`, coverage in `doc/vol_coverage.rst` and the
proofs in `doc/vol_formal.rst`. Software uses `sw/shm_vol_regs.h`.

Features of the meter:

- One header per clock with no stall while the verdict stream is ready, and
  a fixed verdict latency of 11 cycles, as in the scan detector.
- 72-bit prefix keys: up to 64 prefix bits by direction and programmed prefix
  length for each family, and a tag of family, direction and length, so no
  key made under one mode matches another.
- Count-min sketch of four rows of 4,096 counters (7-bit stamp, 32-bit
  saturating count) in packets or bytes, with lazy window reset, forwarding at
  every distance in each row, and the threshold test as four compares at S8.
  Each row's live table sits in one `fakeregfile_64x64`, and only headers,
  scan ops and sketch reads look it up.
- Four-way policer of 256 sets with a GCRA token bucket per entry, its TAT on
  a 64-bit monotonic nanosecond clock with 8 fractional bits, so policing
  needs no free cycle. The cost of all eight profiles is computed at S6 and
  their limit and fit at S7, from the item's own bank, so S8 has no
  multiply.
- Detection with no gap: the header whose estimate reaches the threshold is
  policed by its new entry, and every later header of the prefix sees it.
  Inserts reuse the key's own expired entry, then a free way, then an expired
  auto way, and a refusal writes at most one overflow record per set and
  window. An exceeding header refreshes the hold once less than half remains.
- Scanner that releases expired entries and retires old counters, with the
  overdue rule for sketch indexes, atomic commit over two banks, window salt
  staging, policer salt generations, and software insert, delete and read of
  policer entries and read of the sketch estimate through free pipeline
  slots.

| Target | Requirement | Result | Measured by |
| --- | --- | --- | --- |
| Verdict latency | fixed, at most 14 cycles | 11 cycles for every header, at commit f91e557 | `make vol-coverage` (scenario checks and the `fixed_latency` assertion) |
| Upstream stall | none over 200,000 headers with verdict ready high | none, at commit f91e557 | `make vol-coverage` (`latency_200k`) |
| Detection | every prefix whose true count reaches the threshold listed in that window, by the header that reaches it | 0 misses of 110 crossings on each of seeds 1 to 5, fresh detections in all 10 windows (60 per seed, 40 of them again after a scanner release) | `make vol-accuracy` |
| Light prefixes listed | at most 0.1% | 0 of 22,383 to 22,484 on every seed, highest light estimate 34 against a threshold of 50 | `make vol-accuracy` |
| Nonzero counters per window | at least half | 62% to 77% in every row and window | `make vol-accuracy` |
| Policing bound at 2 and 10 times the rate | at most rate x t plus the tolerance over every interval | met, worst excess 0 bytes | `make vol-accuracy` |
| Policing share over 100 ms | at least 99% of rate x 100 ms | 100.01% at both rates, RTL bit-exact to the model | `make vol-accuracy`, `policing_accuracy_2x` and `_10x` |
| Low power | listed prefixes make no sketch access, exceeding headers write no bucket, only scan ops touch the RAMs when idle | held in every scenario, and no sketch or policer memory is enabled without an item that needs it, nor written by a scan op that leaves its row unchanged | assertions of `shm_vol_top`, `shm_vol_cms`, `shm_vol_pol` and `tb_vol_power` in `make vol-coverage`, `quiet_scan` |
| Line and branch coverage | 90% | 100% of 299 line points and 99.4% of 342 branch points (the two missed arms of the S4 lookup's forwarding are counted as missed although its cover points are hit, see the meter's coverage document), all 53 cover points hit, at commit f91e557 | `make vol-coverage` |
| Proofs | all properties | eleven groups pass: sketch and policer state at S8 equal sequential state (17 and 24 cycles, two policer sets), sketch rules (12), skipped reads listed (15, one policer set), expiry (20), release bound (21), verdicts in order (28), policer decision equal to its reference (12), insert and release records paired (16), from an arbitrary table state; no duplicate policer key (k-induction) and atomic commit (abc pdr) unbounded | `make vol-formal` |
| Mutants | all killed, at most two waived | missed: of 48 rows (24 control, 24 data), 45 killed, V11 and V17 waived as equivalent without an eqy proof, and V33 survives as a known issue, equivalent but beyond the two waivers (see Known issues) | `make vol-mutants` |
| Timing at 333 MHz, slow corner, before placement | no negative slack | worst slack +19.4 ps (`i_time_ns` into a counter of `shm_vol_cfg`), between registers +409.5 ps, 152,908 cells, 26 macros (16 `fakeram7_2048x39`, 6 `fakeram7_256x256`, 4 `fakeregfile_64x64`), 91,930.8 µm², at commit f91e557 with the 50 ps setup uncertainty of `syn/shm.sdc` | `make synth` (`make vol-synth`) |
| Layout at 333 MHz, WC and BC, with 50 ps setup and 20 ps hold uncertainty | every net routed, no DRC violation, no negative setup or hold slack | missed: `shm_vol_key`, `shm_vol_hash`, `shm_vol_age`, `shm_vol_cost` and `shm_vol_cfg` pass at both corners with no DRC violation and no unrouted net, at commit 4285d9b, whose RTL of these units is the present one (worst setup at WC +42.1 ps in `shm_vol_age`, worst hold at BC +8.7 ps in `shm_vol_cost`). `shm_vol_pol` misses setup at WC by 450.9 ps after global route on `i_s4` to `o_s4_listed`, and `shm_vol_cms` reached detailed route at +21.0 ps after global route; neither has a finished layout, and the meter's `shm_evt` was not laid out again (see Known issues) | `make vol-pnr UNIT=<unit>` |


## SYN-cookie proxy

The SYN-cookie proxy (`shm_syn_top`) is the second companion block. It
protects TCP services behind the switch or SmartNIC from SYN floods. For a
service in protect mode it answers every client SYN with a SYN-ACK whose
initial sequence number is a cookie (a SipHash-2-4 MAC over the flow, the
client's initial sequence number, its options and a time slot) and keeps no
state for it. A client that returns a valid cookie gets a flow entry, the
connection is opened to the server on its behalf, and every later header of
the flow gets the offset that maps the server's sequence numbers to the
client's. The block makes no packet edits: it returns one 96-bit verdict per
header, in order and at a fixed latency of 23 cycles, and a packet editor
downstream carries out its action. The proxy is usable alone: it has its own
package (`shm_syn_pkg`), file list (`rtl/shm_syn.f`), documents, model and
tests, and shares the RAM wrappers, FIFOs, event FIFO, AXI4-Lite slave, time
base, scan schedule, sweep, verdict output and bank commit with the other
blocks. Its ID register reads 0x53594E10 (block "SYN", version 1.0).

```
                 S0        S1-S2          S3-S18                 S17-S19               S20          S21       S22-S23
 s_axis_desc --> accept -> classify ---> SipHash-2-4 ---------> flow table read ---> commit ----> write ---> verdict --> m_axis_verdict
 (448 bit)       shm_syn_  shm_syn_class  shm_syn_sip            shm_syn_flow          exact state, tables,    FIFO of 32  (96 bit)
 i_time_ns  ---> age:      service match, 8 shared rounds, then  4 sub-tables x 1,024  state table  records
                 ms clock, direction,     flow hash (S17) and    sets x 4 ways, rows   (shm_syn_       |
                 slot,     tuple, cookie  MAC (S19)              with forwarding       decide),        v
                 grace,    fields, words  tuple -> side buffer                         insert choice  shm_evt --> m_axis_event
                 scanner                                                                             64 x 512    (512 bit)
 s_axi_cfg <---> shm_syn_cfg: registers, two configuration banks, commit, key, service table, software ops, counters
```

The specification is in `doc/syn_specification.rst`, the ports and registers
in `doc/syn_interface.rst` and the test plan in `doc/syn_verification.rst`.
Software uses `sw/shm_syn_regs.h`, generated from the interface document by
`scripts/gen_regs_h.py`.

Features of the proxy:

- One header per clock with no stall while the verdict stream is ready, and
  a fixed verdict latency of 23 cycles, also when every header is a SYN,
  every header is an ACK with a cookie or one flow sends every cycle.
- Up to 16 services, each with its own mode (bypass, learn or protect),
  family, server prefix, port range and advertised MSS and window scale.
  Ingress ports are classed outside or inside, and a header from an outside
  port with a service's source address is dropped as spoofed.
- Cookies of slot parity, MSS index, window scale, SACK permitted and 23 MAC
  bits, valid in their own slot and the next. The slot is a 32-bit counter
  that advances by the slot length in force, so a slot-length commit moves
  no cookie.
- SipHash-2-4 under a 128-bit key, one SipRound per stage, with eight shared
  rounds and then a flow branch (hash at S17) and a MAC branch (S19). Stages
  load only for items that need them.
- Flow table of four sub-tables of 1,024 sets by 4 ways (16,384 flows), one
  set read in each sub-table, forwarding at every distance and exact state
  at the commit stage. Inserts reuse the flow's own expired way, then take
  the candidate set with the most free ways.
- The whole state table of the specification, with a grace period that
  learns established flows from outbound headers only and still checks
  cookies, CLOSING reached by an RST returning to OPEN, and a SYN that never
  writes the table.
- Scanner with the shared schedule and event room rule, a clear pass,
  software insert, delete and read by tuple through free pipeline slots, a
  key commit refused unless every service is in bypass mode and the table is
  empty, and 512-bit insert, release and overflow records with the tuple
  from a side buffer.

| Target | Requirement | Result | Measured by |
| --- | --- | --- | --- |
| Verdict latency | fixed, at most 32 cycles | 23 cycles for every header | `make syn-test` (stream checker in every scenario), `make syn-targets` |
| Upstream stall | none over each 200,000-header trace with verdict ready high | none: 200,000 headers accepted in 200,000 consecutive cycles on each of the six target traces | `make syn-targets` |
| Flood trace, seeds 1 to 3 | every legitimate connection opens and carries its data, no spoofed SYN or failing ACK writes the table, at most one random ACK admitted | met on every seed: 1,000 of 1,000 connections complete at both endpoint models, 8 of 8 established flows learned once, 0 inserts by flood headers, 0 random ACKs admitted (about 151,600 spoofed SYNs and 30,900 random ACKs per seed) | `make syn-targets` |
| Capacity trace, seeds 1 to 3 | at most 0.1% of valid handshakes refused at 70% occupancy | 0.0060%, 0.0030% and 0% (2, 1 and 0 of 33,119) | `make syn-targets` |
| Low power | unprotected headers make no hash and no table access, a SYN and a failing ACK write nothing, a tracked flow writes only on a change or a refresh, only scan and init ops touch the RAMs when idle | held in every scenario (assertions of `shm_syn_flow` and `tb_syn_power`) | `make syn-test`, `make syn-coverage` |
| Timing at 333 MHz, slow corner, units alone before placement | no negative slack | `shm_syn_sip` +141.1 ps with the round stage at +505.4 ps (69,559 cells, 10,004.3 µm²), `shm_syn_class` +1,250.6 ps (22,580 cells, 2,756.3 µm²), `shm_syn_flow` +816.7 ps with the commit stage at +1,245.5 ps (132,639 cells with 64 macros, 191,997.7 µm²) and `shm_syn_age` +807.7 ps (3,226 cells, 417.4 µm²), at commit 1d15ff6 with the 50 ps setup uncertainty of `syn/shm.sdc` | `make syn-unit-synth UNIT=<unit>` |
| Line and branch coverage | 90% (the proxy's stage checks 100%) | 100% of 347 line points and 390 branch points, 52 excluded with reasons, all 123 cover points hit, at commit f91e557 | `make syn-coverage` |
| Proofs | all properties | ten groups pass at the formal size. Verdict order, atomic commit, phase entry and the cookie decision are proved unbounded by k-induction from reset (`syn_order`, `syn_commit`, `syn_phase`, `syn_cookie`). From an arbitrary table state: forwarded rows (11 cycles), forwarded figures and no match after expiry (9), no flow stored twice (12), records paired per way (10), expired ways cleared by a scan op (12), scan visits and pipeline delay (24), so the release bound holds by composition | `make syn-formal` |
| Timing at 333 MHz, slow corner, whole block before placement | no negative slack | +165.8 ps (between registers +598.4 ps), 364,446 cells with 101 macros, 232,795.5 µm², at commit 09a777c, whose proxy RTL is the present one, with the 50 ps setup uncertainty of `syn/shm.sdc` | `make synth` (`make syn-synth`) |
| Layout at 333 MHz, WC and BC, with 50 ps setup and 20 ps hold uncertainty | every net routed, no router DRC violation, no negative setup or hold slack | missed: `shm_syn_decide` and `shm_syn_age` pass (setup at WC +912.5 ps and +37.5 ps, hold at BC +66.0 ps and +12.6 ps, at commit 4285d9b, whose RTL of these units is the present one). None of the other 16 units has a finished layout on its present RTL: `shm_syn_flow_table` misses setup at WC by 12.9 ps after global route, and the rest that reached global route had +19.8 ps to +758.1 ps there (see Known issues) | `make syn-pnr UNIT=<unit>`, `make syn-pnr-check` |
| Mutants | all killed, at most two waived | of 30 rows (15 control, 15 data), 30 killed and none waived. S14 left the table because it does not build, and S31 was drawn in its place | `make syn-coverage` | The proxy's line, branch and cover-point coverage over every proxy scenario and unit run, passing only at 100% with every cover point hit |
| `make syn-formal` | The proxy's proofs at its formal size, every group |
| `make syn-synth` | Yosys and OpenSTA on ASAP7 at the slow corner, the proxy at full size (not in CI) |
| `make syn-pnr-paths`, `make syn-pnr-paths-sip`, `make syn-pnr-paths-cfg`, `make syn-pnr-paths-flow` | The budgets of the proxy's paths between units, from a synthesis with its units kept apart, at the layout size, and of the paths between the runs of its SipHash engine, between the parts of its configuration unit and between the units of its flow table (not in CI) |
| `make syn-pnr UNIT=<unit>`, `make syn-pnr-check`, `make syn-pnr-cells` | The proxy's units through the same flow, config and SDC at full size (flow table at the layout size), the report check of all eighteen units, and cell counts (not in CI) |
| `make syn-mutants` |

The scenarios (`dv/tests/cases/syn`), the unit testbenches of the SipHash
engine and the flow table, and the model's SipHash self-check against the
published vectors and the `siphash24` package run in `make syn-test`. Every
cell of the state table, and every row on an OPENING entry of a service in
bypass or learn mode, is reached by a scenario (`doc/syn_verification.rst`).

## Build and test

The test command is `make ci`. CI runs `.ci/run`, which checks every tool it
calls, installs what the image lacks (ccache among them) and the Python
packages, calls `make ci` and repeats its closing line. `make ci` runs lint,
elab, coverage, formal and mutants of all three blocks under one `make
-j$(nproc)`, and the scenario, unit, formal and mutant runners take their job
slots from that make. The stages run side by side, except that the mutant
stages start once every coverage stage has ended. Each coverage stage runs
every scenario and unit testbench of its block's test target on its coverage
builds with assertions on, so no test runs twice, and the mutant stages take
the scenarios that coverage generated. Each stage logs to `build/ci`, and the
run ends with the wall and processor time of every stage and a line `N
passed, M failed` over all of them.

Every Verilator build compiles through ccache, whose cache is kept in
`build/ccache`, and the C++ is built at `-O1`, because a scenario takes a few
seconds of processor time and a build far longer. The coverage builds of the
scan detector and the meter, top-level and unit, are split by module, and
their mutant rows rebuild exactly these builds with one module changed. In
`make ci` the builds of the unmutated tree therefore come from the coverage
stage's cache, and a row recompiles only the module it changes. A top-level
row runs its scenarios one at a time and stops at the first kill. It starts
with the scenario that killed it before (`dv/mutants/kills.tsv` and
`dv/vol/mutant_kills.tsv`, which the runner writes), then the formal-size
scenarios, and only a row that survives them gets the full-size build. Once a
row is judged, its copy of the tree and its builds are deleted and only its
logs stay, which keeps the peak disk use of a mutant stage near 1.2 GB. The
formal groups `forward`, `blkey` and `release` and the meter's
`vol_cms_rule` and `vol_keys` run smtbmc with bitwuzla, the engine that
reached their depths in the least processor time.

CI on a 2-core machine has 2 hours for a run, so `make ci` of all three
blocks must stay within 10,000 s of processor time and finish within 100
minutes on 2 cores.

`.ci/run` was run in a fresh clone of this tree (commit f91e557) with an
empty HOME and `CI=true` on the 8-core machine, beside a synthesis and a
gate-level run. `make ci` passed with 367 checks passed and 0 failed, in
1,726 s of wall time and 8,823 s of processor time, within the budget of
10,000 s. The whole `.ci/run` took 28 minutes 49 seconds.

| Stage | Wall time | Processor time | Checks |
| --- | --- | --- | --- |
| `lint`, `vol-lint`, `syn-lint` | 7 s, 7 s, 8 s | 6 s, 5 s, 6 s | 1, 1, 1 |
| `elab`, `vol-elab`, `syn-elab` | 4 s, 3 s, 14 s | 3 s, 2 s, 11 s | 1, 1, 1 |
| `coverage` | 860 s | 1,406 s | 77 passed |
| `vol-coverage` | 891 s | 1,017 s | 51 passed |
| `syn-coverage` | 1,098 s | 1,311 s | 82 passed |
| `formal` | 612 s | 788 s | 6 passed |
| `vol-formal` | 692 s | 1,068 s | 11 passed |
| `syn-formal` | 528 s | 596 s | 10 passed |
| `mutants` | 377 s | 899 s | 49 passed |
| `vol-mutants` | 386 s | 1,124 s | 45 passed |
| `syn-mutants` | 299 s | 581 s | 30 passed |

`make ci` has not been run on 2 cores on this tree, so the 100-minute limit
on 2 cores is not shown to be met. Its processor time gives at least 74
minutes on 2 cores, and the stages do not keep 2 cores busy throughout.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full, layout and formal builds |
| `make elab` | Yosys with `read_slang` on the full design: no latch, loop, undriven or multiply driven net |
| `make test` | Unit testbenches of the sketch, the blacklist and the RAM wrapper, the model's hash self-check, and every top-level scenario against the Python model |
| `make coverage` | Line and branch coverage of the RTL and the cover points, over every scenario and unit run |
| `make formal` | SymbiYosys at the formal size, every group |
| `make mutants` | The 30 one-line faults of the mutant table |
| `make accuracy` | Detection accuracy and sketch writes on the accuracy trace, its stress variant and the late variant of both, every seed (model) |
| `make synth` | `make scan-synth`, `make vol-synth` and `make syn-synth` in turn, failing if any fails (not in CI) |
| `make scan-synth` | Yosys and OpenSTA on ASAP7 at the slow corner, the scan detector at full size (not in CI) |
| `make pnr` | OpenROAD flow on ASAP7 at both corners, every unit of the three blocks in turn (see Layout), and the report checks of all three (not in CI) |
| `make pnr UNIT=<unit>`, `make scan-pnr`, `make pnr-check` | One unit, or every unit, of the scan detector at the layout size and its report check (not in CI) |
| `make pnr-paths`, `make vol-pnr-paths` | The budgets of the paths between units, from a synthesis of each block with its units kept apart (not in CI) |
| `make vol-pnr`, `make vol-pnr-cells` | The meter's units at full size through the same flow, config and SDC, and their cell counts (not in CI) |
| `make gls` | Layout-size netlist: one top-level scenario in Verilator and the reset check from X in Icarus Verilog 13 (not in CI, about 16 minutes) |
| `make vol-lint`, `make vol-elab` | The same checks on the meter's file list |
| `make vol-test` | The meter's two unit testbenches and every meter scenario against its model |
| `make vol-coverage` | The meter's line, branch and cover-point coverage over every meter scenario and unit run |
| `make vol-formal` | The meter's proofs at its formal size, every group |
| `make vol-mutants` | The 30 one-line faults of the meter's mutant table |
| `make vol-accuracy` | The meter's detection and policing accuracy traces, every seed (model) |
| `make vol-synth` | Yosys and OpenSTA on ASAP7 at the slow corner, the meter at full size (not in CI) |
| `make syn-lint`, `make syn-elab` | The same checks on the proxy's file list |
| `make syn-test` | The proxy model's SipHash self-check, the unit testbenches of `shm_syn_sip` and `shm_syn_flow`, and every proxy scenario against the model |
| `make syn-mutants` | The 30 one-line faults of the proxy's mutant table, each on a copy of the tree against the proxy's top-level scenarios |
| `make syn-targets` | The proxy's flood and capacity traces on seeds 1 to 3 through the full-size RTL, scored (not in CI) |
| `make syn-unit-synth UNIT=<unit>` | Yosys and OpenSTA on ASAP7 at the slow corner, one proxy unit alone (not in CI) |
| `make ci` | lint, elab, coverage (with every test), formal and mutants of the scan detector, the meter and the proxy, side by side, with the mutants after coverage |

## Measured results

These are the scan detector's figures. The meter's are in its own section
above.

| Target | Requirement | Result | Measured by |
| --- | --- | --- | --- |
| Verdict latency | fixed, at most 14 cycles | 11 cycles for every header | `make test` (scenario checks and the `fixed_latency` assertion) |
| Upstream stall | none over 200,000 headers with verdict ready high | none | `make test` (`latency_200k`) |
| Scanners blocked | at least 99% | missed: 98% (49 of 50) on seeds 26 and 73 of every variant, by admission alone, and on stress seeds 2930 and 5012 and late stress seeds 2059, 4206 and 5681, by replacement, and 100% on every other seed, model at commit 88099c8 | `make accuracy` |
| Benign sources blocked | at most 0.1% | 0% on every seed of every variant, model at commit 88099c8 | `make accuracy` |
| Sketch writes per benign header | at most 0.15 | 0.1122 to 0.1166 (late variant 0.1121 to 0.1172, stress variant 0.1248 to 0.1308, late stress variant 0.1230 to 0.1338), model at commit 88099c8 | `make accuracy` |
| Sketch occupancy at the end of the trace | about 85% | 27.0% to 27.8%, the same with the late variant (stress variant 85.1% to 86.1%, late stress variant 85.0% to 86.0%), model at commit 88099c8 | `make accuracy` |
| Line and branch coverage | 90% | 99.4% of 318 line points and 98.8% of 338 branch points (missed: the elaboration-time check of the third of the threshold, and two arms of the S4 lookup's forwarding in `shm_bl` that its cover points show taken, see the coverage document), all 58 cover points hit, at commit f91e557 | `make coverage` |
| Proofs | all properties | six groups pass: commit proved unbounded, forward (16 cycles), verdict (28), blkey (19) and expiry (20) from an arbitrary table state, release (42) from reset, at commit f91e557 | `make formal` |
| Mutants | all killed, at most two waived | of 50 rows (25 control, 25 data), 49 killed and M04 waived as equivalent; M10 and M14 left the table when their lines moved into the shared modules, at commit f91e557 | `make mutants` |
| Timing at 333 MHz, slow corner, before placement | no negative slack | worst slack +965.9 ps (`i_time_ns[1]` to `u_age.u_time.epoch_r[15]`), between registers +1,192.4 ps (`u_bl.s9_row_r[102]` to `u_bl.rec_r[464]`), 139,618 cells, 105 macros, 348,773.3 µm², with the 50 ps setup clock uncertainty included, at commit f91e557; S8 loop +1,325.1 ps at commit f1fd48b, whose sketch RTL is the present one | `make synth` |
| Layout at 333 MHz, WC and BC, with 50 ps setup and 20 ps hold uncertainty | every net routed, no DRC violation, no negative setup or hold slack | missed: `shm_key`, `shm_hash`, `shm_age`, `shm_cfg` and `shm_evt` pass at both corners with no DRC violation and no unrouted net, each on its present RTL (worst setup at WC +7.1 ps and worst hold at BC +3.2 ps, both in `shm_age`; `shm_cfg` at 3eab00f, `shm_evt` at b9fe602, the others at 4285d9b). `shm_bl` misses setup at WC by 11.2 ps at 3eab00f, on the RTL before its S4 lookup changed. `shm_sketch` misses setup at WC by 66.9 ps after global route at f1fd48b, whose RTL of the unit is the present one, and its detailed route was not run (see Known issues) | `make pnr` |
| Gate-level netlist | one top-level test passes, control outputs known after reset from X | `sw_interleave_layout` passes on the netlist (132,837 cells at the layout size), and every control output is known in each of the 2,600 cycles after reset from X, at commit f91e557 | `make gls` |

The stress variant adds 55,000 benign sources that send to each destination
once, to bring the sketch to about 85% occupancy. Its figures are scored on
the trace's own sources. The late variant moves every scanner header into the
last 20% of the trace, after most benign sources of a set have stopped.

## Layout

Every block comes to more than 40,000 cells, so `make pnr` lays each one out
unit by unit, from one config (`syn/config.mk`) and one SDC (`syn/pnr.sdc`),
with the stock OpenROAD flow on ASAP7 at the WC and BC corners. It lays out
the 7 units of the scan detector at the layout size (2,048 sketch sets, 256
blacklist sets) into `build/pnr`, the 8 units of the meter at full size into
`build/vol_pnr` and the 18 units of the proxy into `build/syn_pnr`, at full
size apart from the 4 units of the flow table, which take the proxy's layout
size. It then checks every unit's reports with `syn/pnr_check.py` and fails
when any unit of any block misses. The units run one after another, because
the detailed routes of `shm_sketch`, `shm_bl`, `shm_vol_cms` and
`shm_vol_pol` each need most of a 24 GB machine, and the whole run takes many
hours on 8 cores. `make pnr UNIT=<unit>` lays out one unit of the scan
detector, `make vol-pnr UNIT=<unit>` and `make syn-pnr UNIT=<unit>` one unit
of the other blocks, and `make pnr-check`, `make vol-pnr-check` and `make
syn-pnr-check` check the reports alone.

Three units of the proxy are too large for one detailed route and are laid
out as their parts. The SipHash engine is laid out as its four runs of
rounds, each an instance of one module laid out under an alias of its own.
The configuration unit `shm_syn_cfg` is laid out as its six parts (the
AXI4-Lite slave, the registers, the control, the counters and the two halves
of the bank commit, which take aliases). The flow table is laid out as four
units (pipe, commit stage, sub-table and sub-table RAM), and one layout of
the sub-table and one of its RAM stand for their four identical instances.
The meter's event FIFO is the same module with the same parameters as the
scan detector's.

Every port delay of a clocked unit refers to one of the unit's own register
clock pins, so the boundary follows the unit's clock tree, with 50 ps of skew
to its neighbours. Paths that cross units within one cycle have budgets at
the unit ports (`syn/pnr_budgets.tcl`, from the `pnr-paths` targets) that add
up to the period less the skew, so the two unit layouts time such a path
together. The top-level glue of each block, and the wiring modules that hold
the parts of a split unit, are not laid out. The constraint, the budget of
every path between units and the figures per unit and corner are in
`doc/synthesis.rst`.

## Known issues

- Layout (`make pnr`), signed off with a clock uncertainty of 50 ps for
  setup and 20 ps for hold, misses, so `make pnr` fails. `shm_key`,
  `shm_hash`, `shm_age`, `shm_cfg`, `shm_evt`, `shm_vol_key`,
  `shm_vol_hash`, `shm_vol_age`, `shm_vol_cost`, `shm_vol_cfg`,
  `shm_syn_decide` and `shm_syn_age` pass at both corners with no router DRC
  violation and no unrouted net, each on its present RTL. The least margin
  is in `shm_age`, setup +7.1 ps at WC and hold +3.2 ps at BC, both on the
  feed-through from `i_hdr_accept` to `o_scan_wait`. `shm_bl` misses setup
  at WC by 11.2 ps, with no DRC violation and hold +17.6 ps at BC, on the S4
  lookup from `i_s4` to `o_s4_listed`, which its budgets leave 1,496 ps. The
  path ran through the set compares of the forwarding, the row select and
  then the key and expiry compares of the four ways. The RTL now forms the
  listed flag on each row that the forwarding can pick, so the set compares
  only select it, but that RTL has not been laid out. The store-flag
  feed-through that its earlier layout missed is gone. `shm_sketch`, on the
  RTL of the present replacement rule, misses setup at WC by 66.9 ps after
  global route on the feed-through from `i_s8_listed` to `o_s8_insert_req`,
  which its budgets leave 210 ps. That path holds none of the logic of the
  rule, and its detailed route, which needs 17 GB, was not run. Before
  placement its S8 loop has +1,325.1 ps, against +1,312.1 ps before the
  mend, but the figures of the sketch layout before the mend (setup +16.2 ps
  at WC, hold +7.6 ps at BC) are not shown to be kept. `shm_vol_pol`
  missed setup at WC by 450.9 ps after global route on the same S4 lookup,
  whose ports keep the default delays, and has not been laid out since that
  lookup changed. `shm_vol_cms` reached detailed route with setup +21.0 ps
  at WC after global route, and its detailed route, which needs most of the
  machine, was not run to its end. The meter's event FIFO is `shm_evt` with
  the same parameters and was not laid out for the meter. The proxy's units
  are listed below. Not laid out again after their last change of RTL or
  config: `shm_bl` and `shm_vol_pol`, whose S4 lookup changed after their
  layouts, and `shm_sketch`, `shm_vol_cms`, the meter's `shm_evt` and 16
  units of the proxy, which have no finished layout of their present RTL.
  None of the passing units above changed since its layout. The scan
  detector's budgets were not derived again on the present RTL: a `make
  pnr-paths` run moves most of them (common margin 0.37), so they stay those
  that its passing layouts were measured with. The armed flag still passes
  `i_bank_inflight` through one AND of each configuration unit. No ECO or
  metal-change script exists in the tree for any unit.
- The top-level glue of each block has no layout of its own. Its paths
  between units are timed only before placement, against the budgets
  (worst crossing +1,021.6 ps in `make pnr-paths` and +881.4 ps in `make
  vol-pnr-paths`).
- The formal groups other than commit are bounded, and none was proved
  unbounded (k-induction and abc pdr stayed undecided). The forward, blkey
  and expiry groups start from an arbitrary table state but keep only 3 free
  key bits and 2 free fingerprint bits. The forward group assumes that a
  header which skipped the sketch read is listed at S8. That assumption is
  checked in every simulation (`p_skip_listed`) but its own formal group
  timed out and is not part of `make formal`.
- The formal release group reaches 42 cycles and assumes that no software op
  is pending. Within that depth only the tighter lag form can fail, and only
  at a scan interval of 4, so the stated release bound is checked in
  simulation (`p_release_bound` in every scenario, and the worst delay in
  `expire_4096`, `release`, `release_commit` and `release_busy`).
- Releases and software ops use free cycles only (design review DR-05).
  Release within one scan period plus 23 cycles holds only while no run of
  accepted headers and software ops is longer than 15 cycles or the scan
  interval minus 4, and every scan op has event room for its blacklist part
  (specification, Release bound).
- A refused source, blocked through its reported sketch slot, is unblocked by
  a window-salt change or a commit that changes the key mode, and counted
  afresh from then (design review AR-07). Software that lists or unlists a
  refused source must also delete its sketch slot (AR-08).
- Formal counterexample traces of the abc engines cannot be written, because
  the witness conversion stops with an error.
- The accuracy trace, as the verification document defines it, leaves about
  27% of the sketch slots valid at its end, not the 85% the requirement
  describes, because admission leaves most benign sources untracked. The
  stress variant of `make accuracy` reaches 85.1% to 86.1%.
- `make accuracy` fails because it misses the detection target on seeds 26
  and 73 by admission alone and on five seeds by the replacement rule (next
  item). On seeds 26 and 73 every variant blocks 49 of the 50 scanners. The
  missed scanners are first admitted at their 75th and 77th destination, and
  even a slot that nothing replaced would reach only 45 and 44 ones against
  the threshold of 46. `make accuracy` prints the exact rate of such misses,
  7.4e-5 per scanner, so 3.7e-3 of traces of 50 scanners miss the target.
  Two changes were tried on a sequential model of the Sketch section.
  Admitting a miss into a set with a way that is not held at one in four
  raises the sketch writes to 0.169 per benign header (one in one, to 0.228),
  against the target of 0.15, and still misses. A threshold conversion with a
  lead of 16 destinations instead of the mean of 7 gives a threshold of 40,
  misses no scanner on seeds 1 to 200 of any variant and lowers the rate to
  1.1e-3 of traces, but it also blocks half of the sources of about 55
  distinct destinations at a setting of 64, and no conversion takes the rate
  below about 3e-4. The conversion and the admission rate are kept, so the
  target stays missed at that rate.
- The replacement rule misses one scanner by replacement on stress seeds
  2930 and 5012 and late stress seeds 2059, 4206 and 5681, which `make
  accuracy` lists. On stress seed 2930 refused misses of returning benign
  sources drain an established scanner that has paused (design review
  RR-21), and on the other four the scanner loses its first headers or its
  new slot to refusals beside ways that are not established, to a claim
  overwritten by a second refusal, to a returning source or to a second late
  scanner that takes turns with it through the claim (RR-19, RR-20, RR-26 and
  RR-28). The present rule was chosen from about 65 rules on seeds 1 to
  4,000 of every variant, where a sequential model of the Sketch section
  misses by replacement on 2 of the 16,000 traces, against 12 for the rule
  before the claim. On seeds 4,001 to 6,000, which took part in no choice, it misses on
  3 of 8,000 traces against 8, so the gain rests on few traces.
- An established source that stops sending keeps its way for the rest of the
  window, and the admitted misses of its set then take turns in the other way
  (design review RR-04). This is not tested.
- The gate-level runs are zero-delay and check no timing.
- `make ci` is not shown to meet its 2-core limit. The last `.ci/run` on 8
  cores took 8,823 s of processor time, within the 10,000 s budget, but no
  2-core run of the present tree was made, and a 2-core run of an earlier,
  smaller tree was stopped after 103 minutes against 100. Most of the
  coverage and mutant time is C++ compilation: each unit testbench's initial
  block becomes one function of tens of thousands of lines, and the unit
  mutant rows rebuild those testbenches. The proxy's mutant rows rebuild its
  plain testbench rather than the coverage build, so they do not reuse the
  coverage stage's cache. The formal time-outs count wall time, so on a
  loaded machine or on 2 cores a group can time out with a fraction of its
  processor time, and the stage fails.
- The scan detector's formal `release` group runs smtbmc with bitwuzla, which
  passed in 211 s of processor time where yices took 518 s. Every formal
  time-out counts wall time, so on a machine loaded far beyond its cores a
  group can reach it without a result, which fails the formal stage.
- The meter's mutants V11 and V17 are waived as equivalent on an argument
  (`dv/vol/mutant_waivers.txt`). Neither has an eqy or mcy proof, because
  both depend on pipeline state that is related only through an invariant.
- The meter's mutant V33 changes `<` to `<=` in the minimum of two sketch
  counts, so it cannot change the estimate. A Yosys equivalence check of
  `shm_vol_cms` shows it equivalent, but an eqy run stopped in partitioning,
  and the table already has its two waivers. It stays in the table as a known
  survivor (`dv/vol/known_survivors.txt`), runs every scenario in `make
  vol-mutants`, and is counted apart from the killed and waived rows.
- The meter's formal groups keep narrow data (3-bit keys, TAT and bucket
  figures below 2^16, millisecond time below 64). The formal size has two
  policer sets, and `vol_pol` proves the forwarding with both, but the
  skipped-read group (`vol_skip`) runs with every header and software op in
  one set and reaches 15 cycles, because with both sets it did not finish
  within its time limit. The release bound cannot fail within 21 cycles (only
  its lag form can, at interval 4). The policer decision is proved against a
  reference written from the specification to 12 cycles (`vol_decide`), with
  assumptions on the cut cost figures, and insert and release records pair up
  to 16 cycles (`vol_records`); both also run as assertions in every meter
  scenario (`make vol-formal`, `make vol-test`).
- The meter's release bound holds under the scan detector's free-cycle
  premise, as design review DR-05 accepts. Policing itself needs no free
  cycle.
- On the meter's detection trace the scanner releases every expired heavy
  entry before its prefix reaches the threshold again, so reuse of the key's
  own expired entry does not occur there (`make vol-accuracy`). It is tested
  by the scenario `expired_beside_free` and the `vol_decide` proof.
- Light-prefix estimates on the detection trace peak at 30 to 34 against a
  threshold of 50, so the light-prefix figure is far from its limit.
- Some logic still repeats between the blocks: the salt generation counter
  of `shm_cfg` and `shm_vol_cfg`, the software op handshake (busy, pending
  and done flags) of the three configuration units, the table forwarding of
  `shm_bl` and `shm_vol_pol` and of `shm_sketch` and `shm_vol_cms` (one
  scheme on different row types and rules), and the pipeline skeleton of the
  two tops (stage registers, in-flight counts, sequence counter) with its
  simulation-only verdict order and latency checks, which is built on each
  block's own item type. The configuration bank commit and the window-salt
  stage are one shared module, `shm_bank_commit`.
- At full size the release-bound checkers of both blocks
  (`formal/shm_shadow.sv`, `formal/vol/shm_vol_shadow.sv`) visit 16 sets a
  cycle, so a late release is reported up to 63 cycles (meter 15) after the
  bound is passed, and one in the last such cycles before a reset in
  mid-scenario is not reported. At the formal size every set is visited in
  every cycle and the report is on time.
- The proxy's units have no finished layout on their present RTL, apart
  from `shm_syn_decide` and `shm_syn_age`. The machine's 24 GB went to the
  detailed routes of `shm_bl` and `shm_sketch`, and the detailed routes of
  `shm_syn_class` and `shm_syn_sip_mac` were ended by the kernel's
  out-of-memory killer while they shared the machine. `shm_syn_flow_table`
  misses setup at WC by 12.9 ps after global route on `i_row`, the read data
  of the RAM unit, whose budget leaves 200 ps before the register. The
  AXI4-Lite slave laid out alone repairs hold on its pass-through outputs
  only to about -70 ps after clock tree synthesis, because those outputs
  drive nothing inside the unit, so it would fail hold; laying it out with
  `shm_syn_cfg_regs` would avoid that. The synthesis document lists every
  unit's state and its figure after global route. `shm_syn_decide` is timed
  port to port against 1,800 ps with no budgets, so its layout does not show
  that it fits its share of the commit stage.
- The layout flow writes the constraints, budgets included, at its synthesis
  step, so a layout that reuses an earlier synthesis of a unit runs with the
  budgets of that synthesis. `make pnr-cells` and `make vol-pnr-cells` write
  into the same folders as the layouts (`make syn-pnr-cells` does not).
- The proxy's proof groups on the table are bounded (9 to 24 cycles) and
  keep narrow data (3-bit fingerprints, times below 64 ms). The figure
  checks of the forwarding group reach writes up to three items ahead, and
  the flow groups cut the flow unit's inputs, the classification, the
  SipHash engine, the configuration and the event FIFO, so what the front
  of the pipeline guarantees is assumed there. The release bound is proved
  as a composition of four groups, with the visit bound at a scan interval
  of 4 only, and is checked end to end only in simulation at the formal
  size. `syn_phase` assumes that no flow is stored twice (`a_one_match`),
  which `syn_flows` proves and simulation checks. `p_cookie_reason`,
  `p_synack_mac` and record pairing at the event port are checked in
  simulation only. The cookie proof cuts the MAC, so the MAC message is
  checked only by the SipHash unit testbench and the scenarios.
- The proxy's coverage excludes code of `shm_sweep` and `shm_time_base` that
  its tie-offs make dead, and `scan_cause` of `shm_syn_flow_commit`, whose
  `return` lines Verilator does not count (proxy coverage document,
  Exclusions). A refused software insert and a replacement in the last
  sub-table are reached at the formal size only.
- Every row of the proxy's mutant table runs the top-level scenarios, because
  a build of the flow table's unit testbench takes minutes per row, so no
  row uses a unit testbench. The mutant runner does not run the scenarios on
  the unmutated tree, so a scenario that failed on the design would count as
  a kill. In `make ci` the coverage stage guards this, but `make syn-mutants`
  alone does not.
- The proxy's configuration unit and classification unit have no unit
  testbench. They are checked by the top-level scenarios only.
- A late retransmission of a client's handshake ACK or first segment still
  carries a valid cookie for up to two slots. If it meets the flow's CLOSING
  entry, the state table reuses the way for a new connection and the old
  flow's remaining packets are dropped.
- A flow whose server sends nothing during the whole grace period is not
  learned, and its inbound headers are dropped as bad cookies afterwards.
- An RST with a flow's exact tuple releases its OPENING entry, as the state
  table says, so an attacker who knows the client's address and port can
  cancel a handshake in progress. The client's retransmitted ACK or first
  segment opens the flow again while its cookie is valid (scenario
  `rst_on_opening`), but a server SYN-ACK that arrives before it finds no
  entry and passes to the client untranslated.
- The grace period is one flag for the block. A commit that adds or changes
  one service in protect mode, changes only prefix register bits that take
  no part in the match, or puts a disabled service into protect mode passes
  the failing ACKs of every protected service as grace passes for the grace
  time and lets their outbound headers be learned.
- Every header of a CLOSING entry refreshes it, so RSTs with the exact tuple
  of a closed flow keep its entry until they stop.
- No proxy scenario makes a counter wrap or loses an overflow record at the
  event FIFO.
- A service switched from protect to bypass mode during a handshake keeps
  the OPENING entry, and the client's ACK is dropped with reason opening
  until the handshake timeout.
- The slot counter cannot reach 2^32 in simulation, so only the previous
  slot of slot 0 (0xFFFFFFFF) is tested, not the step from 0xFFFFFFFF to 0.
- At the formal and layout sizes the fingerprint keeps fewer hash bits, so
  two flows can share an identity there without equal flow hashes.
- The proxy's event FIFO (64 x 512 bits) sits in 32 `fakeregfile_64x64`
  with 16 of their 64 rows used, and the tuple side buffer in 5 of them with
  32 rows used, because the register-file wrapper offers only 64-row
  macros.
- The proxy's record checker stops checking insert and release pairing after
  the first cycle with event ready low, and its fixed-latency check holds
  only until the verdict stream first stalls.
- The initialization sweep logic is repeated in `shm_age`, `shm_vol_age` and
  `shm_syn_age`, because the scan detector's formal scripts cut its init
  registers by name.

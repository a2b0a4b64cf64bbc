SYN-cookie proxy verification
=============================

The proxy is verified against one transaction-level reference model, written
in Python from the SYN-cookie proxy specification and the SYN-cookie proxy
interface document by engineers who did not read the RTL. A scenario runs
every connection closed-loop through the model, a model of the packet editor
and TCP endpoint models at both ends. The model writes the stimulus and every
handshake that the proxy must make into files, and the directed SystemVerilog
testbench that the other blocks use (``tb_top``) drives them into
``shm_syn_top`` under Verilator and compares every handshake with its cycle.
The SipHash engine and the flow table also have unit testbenches of their own.

Reference model
---------------

The model lives in ``dv/syn/model`` and needs Python 3.11, NumPy and, for its
self-check, the ``siphash24`` package.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``syn_params.py``
     - Size profiles (full, layout, formal), constants of ``shm_syn_pkg``,
       codes of rows, columns, actions, reasons, records and ops, the
       register map, and the packing of descriptors, verdicts and records
   * - ``syn_sip.py``
     - SipHash-2-4, the flow and MAC messages byte by byte, the message
       words of the engine, and a NumPy form for many messages at once
   * - ``syn_table.py``
     - Flow table and state table, changed by one item at a time: headers,
       software ops, scan ops and initialization writes
   * - ``syn_model.py``
     - Classification, cookies, and the cycle scheduler around the table
       with the register file, the banks, the slot counter, the grace timer
       and the scanner
   * - ``syn_tcp.py``
     - Packet editor, TCP endpoints and the network that joins them to the
       model
   * - ``syn_scenarios.py``
     - Scenario generators and the checks that each scenario reaches its case
   * - ``syn_selfcheck.py``
     - SipHash self-check
   * - ``syn_cells.py``
     - Lists the state table cells that each scenario reaches

The parts that do not depend on the block are shared with the scan detector's
and the meter's models: ``dv/cycle_parts.py`` holds the time base, the scan
schedule, the event FIFO, the verdict port, the intake of stimulus lines and
the timing of the register slave, and ``dv/stimulus.py`` holds the writer of
the test files and the stimulus methods of the scenario builders.

The table model is sequential. Items change it one at a time in acceptance
order, which is what the specification defines as the result of forwarding
and of the exact state at the commit stage, so the model keeps no pipeline of
rows. Each item is decided in its S20 cycle with the settings of the bank it
sampled at S0, its millisecond time, slot number and grace flag, and the key
in force in its S0 cycle. A header is classified, its flow hash and its
cookies are computed, and the state table cell of its row and of the live
entry of its flow gives the verdict and the table change, with the insert
rules of the specification.

The scheduler steps one cycle at a time and places every item at S0 by the
slot rules of the specification: initialization items in cycles 0 to N - 1,
descriptors from cycle N + 21 by the ready rule, then a pending software op
and a due scan op under the event room rule. Records enter the event FIFO at
the end of S21 with free entries counted at the start of the cycle, counters,
``OCCUPANCY`` and software results are visible from t + 22, and the verdict
reaches the port or the verdict FIFO at t + 23. Each register change is
scheduled for the cycle in which the interface document (Register timing)
makes it visible, so every read has an expected value.

Where the documents leave a choice open, the model takes these readings.

.. list-table::
   :header-rows: 1

   * - Point
     - Reading in the model
   * - Slot length
     - The length of the next slot is taken at each advance from the bank
       active in that cycle, before a commit applied in the same cycle
   * - Software results
     - A delete reports the place and the removed entry. Not found reports
       zero in every field.
   * - Learning insert
     - The new PASSTHRU entry has both FIN flags clear, also when the
       inserting header carries FIN
   * - CLOSING reached by an RST
     - The verdict reports column CLOSING with the reason of the OPEN or
       PASSTHRU column that handles the header
   * - Clear during a clear pass
     - Requests one further pass, which starts at the next pass boundary
   * - Grace start
     - A commit starts the grace period when the mode field of any service
       becomes protect, also of a disabled service, and when any bit of the
       prefix registers of a service in protect mode changes, also a bit
       past the prefix length or above bit 31 of an IPv4 prefix
   * - Records lost at the event FIFO
     - ``CNT_LEARNED`` and ``CNT_RELEASE`` c count the records an item makes,
       also those lost at the FIFO. A lost overflow record counts as written
       for its millisecond (no scenario runs this case).
   * - Software op of an IPv4 flow
     - Bits 127:32 of the operand addresses are ignored, as in the descriptor
   * - IPv4 bit of a record
     - Taken from the family of the header or op, so an insert by an IPv6
       header with IPv4-mapped addresses has bit 6 clear although its tuple
       equals that of the IPv4 flow
   * - Key commit with a configuration commit
     - A ``CTRL`` write with bits 0 and 1 decides the key before the commit
       is pending, so the key is accepted when the other conditions hold

SipHash self-check
------------------

``python3 dv/syn/model/syn_selfcheck.py`` stops with an error when any of
these fails:

* the 64 outputs for key 00 to 0f and the messages of 0 to 63 bytes 00,
  01, 02 and so on, published with the reference implementation of "SipHash: a fast
  short-input PRF" (Aumasson and Bernstein), and the 15-byte example of the
  paper's appendix,
* the model against the ``siphash24`` package on random keys and messages of
  0 to 79 bytes, the 36-byte and 45-byte lengths among them,
* the byte order of addresses, ports, initial sequence number, option byte
  and slot in the messages, and the length byte of the last word,
* the flow hash and the MAC recomputed from the state after the four shared
  words, as the engine branches, and the NumPy form against the scalar one.

``dv/syn/run_tests.py`` runs the same check on 200 random messages before it
generates anything and generates nothing if it fails.

Editor and endpoint models
--------------------------

The editor model carries out a verdict on the packet that produced it.

.. list-table::
   :header-rows: 1

   * - Action
     - Packets the editor sends
   * - PASS
     - The packet, unchanged, to the side it was going to
   * - DROP
     - None
   * - SYNACK
     - A SYN-ACK to the client with sequence number ``value``,
       acknowledgement the SYN's sequence number plus one, and the verdict's
       MSS, window scale (15 for none) and SACK permitted
   * - OPEN
     - A SYN to the server with the ACK's sequence number minus one and the
       verdict's options. The ACK and its data are consumed.
   * - ESTABLISH
     - An ACK to the server with the SYN-ACK's acknowledgement and its
       sequence number plus one, and an ACK to the client with sequence
       number SYN-ACK sequence plus one minus ``value``
   * - FORWARD
     - Inbound: acknowledgement and SACK blocks plus ``value``. Outbound:
       sequence number minus ``value``.
   * - RESET
     - An RST to the client with sequence number ``value``

Each endpoint is a small TCP: a three-way handshake from the client or a
listening server, data in segments of its MSS within a window of 32
segments, an acknowledgement for every data segment, FIN from each side once
its data is acknowledged, and go-back-N retransmission with a timeout of 300
cycles that doubles on every retry, up to 12 retries. A server can refuse a
connection with an RST, and either end can abort with an RST after a given
number of bytes. Every payload carries its offset in its own stream, and the
receiver checks these numbers:

* every segment in a synchronized state has a sequence number within 2^20 of
  the next one expected,
* every acknowledgement lies between 2^20 below the oldest unacknowledged
  number and the next number to send,
* a payload taken in order arrives at the stream offset that it was sent
  from, so a wrong offset anywhere in the proxy shows at once,
* at the end, each side has received every byte the other sent, both FINs
  have been taken, and a connection expected to be reset has seen its RST.

An RST outside the receive window is ignored, as a real stack ignores a
spoofed one. A scenario fails when any check of any connection fails.

The network delivers the editor's packets after 4 to 12 cycles and keeps each
path in order. Packets bound for the proxy are queued and presented one per
cycle, from an outside ingress port (300) for the clients and an inside one
(4) for the servers. The network runs inside the model's cycle loop and adds
the descriptors of a cycle before the model takes them, so the written
stimulus holds exactly what the model saw. The generator runs the model a
second time on the written files and refuses the scenario if anything
differs. Scripted headers, spoofed ones among them, enter the same queue.

Testbench
---------

The proxy runs on the testbench of the other blocks, ``tb_top``, built on the
proxy's file list ``dv/syn/tb/tb.f`` with the proxy's header
``dv/syn/tb/tb_block.svh`` at the full and formal sizes. It reads the five
files of a scenario in the format of the scan detector (see Shamisen-SCD
verification, Test files) with the proxy's widths: 448-bit descriptors (112
hex digits), 96-bit verdicts (24) and 512-bit records (128). It compares
every descriptor handshake, verdict, record, write response and read response
with the expected cycle and value, and checks in every cycle that no ready or
valid output is high in reset and that a stalled stream holds its value.

Two checkers are bound into ``shm_syn_top`` in every scenario
(``dv/syn/tb/tb_syn_bind.sv``). The shared stream checker ``tb_stream``
asserts verdict order by the sequence field, the fixed latency of 23 cycles
and an open input until the verdict stream first stalls. ``tb_syn_records``
asserts that every record taken has a known kind and cause, a place within
the table, zero in the fields its kind leaves out, a consistent state byte
and IPv4-mapped addresses for an IPv4 flow, and, while the collector has
taken every record since the reset, that an insert goes to a way without a
live insert and a release removes the way's inserted entry.

The low-power checker ``tb_syn_power`` (``dv/syn/tb/tb_syn_power.sv``) is
bound into ``shm_syn_top`` in every scenario as well. It follows each header
that classification leaves unprotected (row NONE, spoofed headers included)
from S3 to the verdict, and checks the low-power rules of the specification
at the enables of the hash engine, the side buffer and the flow table.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Assertion
     - Statement
   * - ``unprotected_no_hash_stage``
     - An unprotected header enables no round stage of the flow branch or
       the MAC branch.
   * - ``unprotected_no_side_buffer``
     - An unprotected header writes no tuple into the side buffer at S3 and
       reads none at S20.
   * - ``unprotected_no_table_read``, ``unprotected_no_table_write``
     - An unprotected header reads no sub-table at S17 and writes none at
       S21.
   * - ``quiet_header_writes_nothing``
     - No sub-table is written at S21 for an inbound SYN, for an inbound
       ACK-bearing header whose cookie fails while its flow has no live entry
       or an OPENING one, or for a header of a live flow whose commit leaves
       the entry's phase, FIN flags and stored value unchanged and refreshes
       no expiry that the refresh rule calls for.
   * - ``table_read_by_item``, ``table_write_by_item``
     - A sub-table is read only for a header, a software op or a scan op at
       S17, and written only for one of these at S21 or for an init op
       before the input opens. With no traffic only scan ops touch the table.

The cookie result that ``quiet_header_writes_nothing`` takes is the commit
stage's own, which ``p_cookie_check`` ties to the cut MAC (see Proofs). A
change of the stored value counts as a state change, because a valid cookie
that differs from the stored one replaces it in an OPENING entry.

``shm_syn_phase_props`` (``formal/syn/shm_syn_phase_props.sv``) is bound
into ``shm_syn_top`` in every scenario and in the formal harness. Its
properties are one-expression clocked assertions that both Verilator and
Yosys read, grouped by the parameter ``CHECKS``, and every group runs in
simulation. The assumption ``a_one_match`` of the phase group is checked
like an assertion there. Two assertions run in simulation only, because
they depend on table contents and on classification many stages back:
``p_cookie_reason`` (an inbound ACK-bearing header of a protected service
gets a cookie reason exactly when its cookie is valid and its flow has no
live entry, an OPENING entry or a CLOSING one) and ``p_synack_mac`` (a
SYNACK verdict belongs to a header that had its MAC computed).

Running
-------

``make syn-test`` builds the testbench and the unit testbenches, runs the
units, and then runs ``python3 dv/syn/run_tests.py``, which regenerates every
scenario of
``dv/tests/cases/syn`` into ``build/syn_tests``, runs the simulator of the
scenario's size on each (``build/syn_tb/Vtb_top`` and
``build/syn_tb_formal/Vtb_top`` unless ``--sim`` and ``--sim-formal`` name
others), and prints ``N passed, M failed`` as its last line. The options are
those of the other blocks' runners (``--only``, ``--profile``,
``--generate-only``, ``--stimulus``, ``--first-failure``, ``--jobs``,
``--unit-results``). A scenario passes only when the simulator exits with
zero and prints ``PASS <name>``. A generation error, a failed endpoint check,
a missing simulator, a crash or a time-out counts as a failure. Scenarios
that fail on the current RTL are listed in ``dv/syn/known_failures.txt`` with
a reason, and are counted as in the other blocks.

``make syn-coverage`` runs the same scenarios and unit testbenches on
coverage builds, with assertions on, and fails unless every line, branch and
cover point is reached. It is the proxy's stage of ``make ci``, so
``make syn-test`` does not run in CI. The generated scenarios are left in
``build/syn_cov/tests`` in the layout of the other blocks' coverage stages,
so that a mutant run can take them with ``--stimulus``.

A case file is a small JSON object with the scenario name, the generator, the
size, the seed, generator parameters and a one-line description. The bus runs
faster than real time, 1 ms a cycle unless a scenario says otherwise, so that
timeouts, slots and scanner passes fit into some thousands of cycles.
Initialization takes 1,045 cycles at the full size and 22 at the formal size.
The first slot after reset lasts 8,000 ms, so a scenario about slot
boundaries runs for about 10,000 cycles.

Scenarios
---------

Every scenario checks every handshake of the proxy with its cycle, and every
scenario with a network checks every connection at both ends. The Checks
column lists the further checks that the generator makes on the model's
output before it writes the files. Scenarios are at the full size unless
marked formal.

.. list-table::
   :header-rows: 1
   :widths: 20 36 28 16

   * - Scenario
     - Set-up
     - Checks
     - Covers
   * - ``one_syn``
     - One SYN to a protected service, then a SYN-ACK from the client side
     - A cookie is sent
     - Cookies
   * - ``syn_then_ack``
     - A SYN, its ACK 30 cycles later and the ACK again one cycle behind
     - Cookie valid, then opening
     - Cookies
   * - ``connection``
     - One connection with data both ways and FIN from both ends
     - Endpoints
     - Editor contract
   * - ``syn_ack_back_to_back``
     - Three flows: SYN, ACK in the next cycle and the same ACK one cycle
       behind, then each connection runs on
     - Cookie valid, open again, established
     - Forwarding at distance 1
   * - ``synack_after_insert``
     - The server's SYN-ACK 1, 2, 3, 4 and 21 cycles after the inserting ACK
     - Established and establish again
     - Forwarding at every short distance
   * - ``lost_syn_recovered``
     - The first SYN to each server is lost, and the clients wait for the
       server before they send
     - Open again
     - SR-07
   * - ``cookie_replaced``
     - Two SYNs of one client with other options, both ACKs, the first again
     - Open again with each cookie, and the offset taken against the one
       stored last
     - State table, OPENING
   * - ``spoofed_rst_and_syn``
     - RSTs with the client's address on its own and nearby ports while the
       flow sends, a spoofed SYN, and a new connection on the same tuple
       after the close
     - No release by an RST. SYN on tracked, SYN on closing, reused.
     - SR-02
   * - ``outside_source``
     - SYN-ACK, RST, ACK, FIN and SYN from an outside port with the
       server's source address, an outbound header of an unknown flow and
       one between inside hosts
     - Spoofed, untracked, unprotected
     - SR-06
   * - ``slot_boundary``
     - SYN and ACK across the first 1-second boundary, in its cycle, and two
       slots apart
     - The reason of every ACK
     - Cookies, slots
   * - ``slot_wrap``
     - ACKs in slot 0 with cookies of slots 0xFFFFFFFF, 0, 0xFFFFFFFE, 1 and
       0x7FFFFFFF
     - Valid for the first two only
     - SR-05
   * - ``full_sets`` (formal)
     - Eight inserts fill the table, three refused cookies (two in one
       millisecond), a refused learning header, then an expired way replaced
       and a scan interval of 4
     - Three overflow records, a replacement and a handshake expiry
     - Flow table, insert and refusal
   * - ``expired_beside_free``
     - A flow's OPENING entry expires unreleased with free ways beside it,
       then its ACK comes again, and a software insert of another expired
       flow
     - Each insert reuses the released way
     - Flow table, no flow held twice
   * - ``fin_both_directions`` (formal)
     - One connection, close timeout 100 ms, scan interval 4
     - One release, cause closed
     - FIN handling, scanner
   * - ``rst_each_phase``
     - Aborts by each side in OPEN and PASSTHRU, a server that refuses, a
       client RST in OPENING, and RSTs on a CLOSING entry
     - Releases by client and server reset only, RSTs in CLOSING
     - State table, RST rows
   * - ``syn_on_open_and_closing``
     - SYNs on OPEN and PASSTHRU flows, and a new connection on a closed
       tuple
     - SYN on tracked, SYN on closing, reused
     - SR-02
   * - ``options``
     - Twelve connections with every MSS table entry, values between and
       below them, absent options and window scales of 0 to 15
     - The options the server sees and those in the client's SYN-ACK
     - Cookie option encoding
   * - ``one_flow_every_cycle``
     - One flow with 300 segments each way in segments of 100 bytes
     - A run of back-to-back headers of at least 150
     - Line rate, forwarding at distance 1
   * - ``every_syn``
     - 3,000 SYNs from new sources, one per cycle
     - Every verdict a cookie, no record, no stall
     - Line rate, SYN writes nothing
   * - ``every_ack``
     - 3,000 ACKs with valid cookies of new flows, one per cycle
     - One insert per ACK
     - Line rate, inserts
   * - ``mixed_unprotected``
     - IPv4 and IPv6 connections, with UDP, fragments, other ports, IPv6
       sources and inside-to-inside headers among them
     - Unprotected headers pass
     - Classification
   * - ``sw_delete_in_flight``
     - Deletes injected 1, 2, 3, 5, 10, 19, 20, 21, 22 and 25 cycles after
       each inserting ACK, and a header one cycle behind a delete
     - Every delete finds its flow, the later header finds none
     - Software ops against traffic
   * - ``key_commit`` (formal)
     - A key commit with a service in protect mode, then with an entry, a
       clear, an accepted commit and ACKs with old and new cookies
     - Key commits refused, refused, accepted. Old cookie bad, new valid.
     - Key commit
   * - ``grace_protect``
     - Four long transfers in bypass mode, a commit to protect with a grace
       period of 400 ms, 300 spoofed ACKs and three new connections
     - No insert from the flood, exactly the four established flows learned
     - SR-01
   * - ``protect_to_bypass``
     - Three long proxied transfers, a commit to bypass, then a new
       connection
     - Endpoints, tracked and untracked verdicts
     - Modes
   * - ``service_added_and_drained``
     - A protected service is added over three running connections with a
       grace period of 2,000 ms. Another is put in bypass and disabled once
       its flows have closed, and a new connection to it follows.
     - The three flows are learned, the drained flows complete
     - SR-03
   * - ``slot_length_commit``
     - A commit from 1 to 4 seconds in slot 1, with SYN and ACK pairs around
       both following boundaries
     - The boundaries at 1,000 and then 4,000 ms, the reason of every ACK
     - SR-05
   * - ``service_commit_traffic``
     - Twelve commits of advertised options, a further service and port
       classes while one flow sends every cycle and new connections open
     - Every commit applies
     - Bank commit
   * - ``time_wrap_and_step``
     - The bus wraps through zero, steps back 10 s and forward 5 s during
       three transfers
     - Two steps
     - Time base
   * - ``expiry_each_phase`` (formal)
     - OPENING, OPEN, CLOSING and PASSTHRU entries with short timeouts and a
       scan interval of 4
     - Causes 0, 0, 1 and 2, each within one pass plus 35 cycles of its
       expiry
     - Scanner, release bound
   * - ``sw_ops``
     - Inserts of a proxied IPv4 and a learned IPv6 flow, reads, traffic,
       an insert over a live entry, refused commands and deletes
     - Results, offsets, three refused writes
     - Software ops
   * - ``event_backpressure``
     - 200 inserts while the collector stalls for 800 cycles, scan interval 4
     - 136 records lost
     - Event FIFO, room rule
   * - ``pairs_long_run``
     - 60 connections, some reset, with short timeouts and a scan interval
       of 4 over more than two passes
     - Per way, inserts and releases alternate and all are released
     - Record pairing
   * - ``regmap``
     - Reads of reset values, writes out of range, with partial strobes, to
       read-only and unmapped addresses, read-back, and a commit while one is
       pending
     - None beyond the handshakes
     - Register map
   * - ``verdict_backpressure``
     - Three transfers and 400 SYNs with verdict ready low for 1 to 40 cycles
     - Endpoints
     - Verdict FIFO, hold flag
   * - ``reset_in_traffic``
     - A reset of 5 cycles during inserts, a read in the first cycle after
       it, configuration again and new inserts
     - Inserts after the reset
     - Reset
   * - ``random_mix``, ``random_mix_formal``
     - Connections with random options over protect, learn and bypass
       services, spoofed headers, software reads and commits
     - Endpoints
     - Mixed traffic
   * - ``state_table_cells``
     - Scripted headers on OPENING, OPEN, PASSTHRU and CLOSING entries, on a
       CLOSING entry reached by an RST, and on OPENING entries of a service
       moved to bypass
     - The reason of every header
     - State table
   * - ``refresh_rule``
     - Headers at chosen times on an OPEN and a CLOSING entry, each followed
       by a software read
     - None beyond the handshakes
     - Refresh rule
   * - ``fuzz_formal_1`` to ``fuzz_formal_3`` (formal), ``fuzz_full``,
       ``fuzz_full_2``
     - Random headers of 4 to 12 flows in 85 to 100% of the cycles,
       timeouts of 30 to 60 ms, scan interval 4, software ops every 40 to
       150 cycles
     - Valid cookies, establishes, learning, reuse, both resets, and
       releases by expiry (formal) and software
     - Forwarding at every distance, state table
   * - ``commit_window``
     - Pairs of commits of the advertised MSS while a SYN is accepted in
       every cycle, with ``STATUS`` read every other cycle
     - Every commit applies, and a second one waits on the other bank
     - Bank commit timing
   * - ``key_commit_races`` (formal)
     - Key commits right after a configuration commit, while a software op
       is busy, and after both
     - Refused, refused, refused, accepted
     - Key commit
   * - ``grace_edges``
     - Failing ACKs in every cycle around a grace period of 20 ms, with
       ``STATUS`` read every other cycle
     - Exactly 20 grace passes
     - Grace timer
   * - ``clear_full``
     - 200 live entries, a clear requested a third into a pass and a second
       one during the clear pass, scan interval 4
     - Every entry released by the clear, two clear passes
     - Clear
   * - ``time_step_edges``
     - A difference of exactly 1 ms in every cycle, then 1 ns more, 1 ns
       back and a slower bus
     - Steps at the second and third change only
     - Time base
   * - ``sw_during_init``
     - A software insert written in the first cycles after reset, with
       reads during and after initialization
     - The op is injected in the first cycle after initialization
     - Software ops, reset
   * - ``flood_trace``
     - The flood scenario of the specification (Flood scenario), seed 44
     - At least 200,000 headers, at most one random ACK admitted, exactly
       the eight established flows learned, no insert from the flood
     - Flood requirement, SR-01
   * - ``slot_commit_handshakes``
     - Six connections whose SYN comes before a commit from 1 to 4 seconds
       and whose ACK comes after it
     - No bad cookie, one insert per connection
     - SR-05
   * - ``spoofed_rst_short_close``
     - RSTs on a transfer's own tuple with a close timeout of 60 ms and a
       transfer of several thousand cycles
     - No release
     - SR-02
   * - ``forged_server_on_opening``
     - A SYN-ACK and an RST from an outside port with the server's address
       while each of two flows is OPENING
     - Two spoofed drops, no release
     - SR-06
   * - ``rst_on_opening``
     - An inbound RST with the exact tuple on OPENING entries, followed by
       the client's retransmitted ACK, or by the server's SYN-ACK and then
       the client's first segment. RSTs at distance 1, the server's RST on
       OPENING, and an OPENING entry of a service moved to bypass mode.
     - The reason of every header, records insert, release and insert
       again, the offset against the reinserted cookie, RESET value
     - State table, OPENING
   * - ``state_table_edges``, ``state_table_back_to_back``
     - Flag combinations at the edge of every row (SYN with FIN, SYN with
       ACK inbound, RST with SYN or ACK, no flags, FIN without ACK), FIN
       flags through a CLOSING entry reached by an RST, and every row on
       OPENING entries of services moved to bypass and to learn mode. Headers
       3 cycles apart, then in consecutive cycles and followed by 2,000
       random headers with any flag byte, ingress ports at the class edges,
       junk in the ignored bits and timeouts of 30 to 60 ms.
     - The reason of every header, the entry after each step by a software
       read, no FIN flag in an insert record
     - State table, SR-02
   * - ``expiry_edges``
     - Headers 1 ms before and at the expiry of OPENING, OPEN and CLOSING
       entries, and with 53 and 52 ms left of a 60 ms timeout
     - Open again, then an insert that reuses the expired way, refresh at
       52 ms left only
     - Liveness, refresh rule
   * - ``opening_slots``
     - An OPENING entry across the first slot boundary: the previous slot's
       cookie, a new SYN and its cookie, a failing cookie. Then a slot
       length committed in the cycle of the next advance.
     - Stored cookie and expiry after each, offset against the stored one,
       the new length from the advance after the commit
     - SR-07, cookies, slots
   * - ``regmap_edges``
     - Reads of every register after reset and of unmapped gaps, writes at
       both sides of every range, partial strobes, read-only and unmapped
       writes, and a read in the cycle of a write to the same register
     - Every response, and every reset value that does not move with time
     - Register map
   * - ``key_commit_edges`` (formal)
     - Key commits with a service in learn mode, a disabled service in
       protect mode, a valid expired entry and then a clear, together with
       a configuration commit, and the key change procedure while flows
       send
     - Refused, accepted, refused, accepted, accepted. Old flows dropped and
       new cookies valid after the change.
     - Key commit
   * - ``sw_ops_phases``
     - Read, insert and delete on entries in every phase, reads and deletes
       of absent and expired flows, a learned insert over a proxied entry,
       an IPv4 op with junk in the upper address words, and ``OP_STATUS``
       read while an op runs
     - Result and entry fields of every op, releases by software only
     - Software ops
   * - ``sw_op_distances``
     - Software rewrites of live flows with a header of the flow 1 to 6 and
       20 to 22 cycles behind the op, and RSTs that many cycles ahead of a
       software read
     - The new offset in every FORWARD, CLOSING in every read
     - Software ops against traffic
   * - ``refusals`` (formal)
     - All candidate sets full, then refused cookies in every cycle for
       three milliseconds, an IPv6 cookie, a learning header and refused
       software inserts
     - One overflow record per millisecond with a refusal, values and family
       bits of the records
     - Overflow records
   * - ``first_millisecond`` (formal)
     - Refused cookies, a learning header and a software insert in
       millisecond 0 after reset
     - One overflow record, with millisecond 0
     - Overflow records
   * - ``clear_in_traffic`` (formal)
     - A clear requested while headers of eight flows take 80% of the cycles
     - One clear pass, releases by the clear
     - Clear
   * - ``event_loss_edges``
     - The collector stalled with the FIFO exactly full, one more record, a
       record in a single cycle of ready, a sticky clear in the cycle of a
       loss, an item whose second record finds no room, a lost learned
       insert and a software op waiting for room
     - The lost records, sticky reads, counters of lost records
     - Event FIFO, room rule
   * - ``port_classes``
     - Class bits of ports 0, 1, 32, 33, 254, 255, outside ports 256 and
       65535, spoofed sources of services in every mode, services at the
       limits of prefix length (0, 24, 32, 33, 128), port range (inclusive
       ends, empty range, full range), family and index (0 to 15), prefix
       bits past the length, and a class change by a commit
     - Reason and service of every header
     - Classification, SR-06
   * - ``option_edges``
     - A non-ascending MSS table, MSS values at and around its entries,
       window scales up to 15, options on the ACK, and an MSS table commit
       between a SYN and its ACK
     - MSS index of every cookie, the committed entry in the OPEN
     - Cookie option encoding
   * - ``mapped_tuples``
     - One flow through IPv4 headers and IPv6 headers with the IPv4-mapped
       addresses, and an IPv6 flow whose client has the same low 32 bits
     - Equal cookies, the shared entry, software ops of both families
     - Tuples
   * - ``reset_edges`` (formal), ``reset_edges_full``
     - A one-cycle reset with a software op busy, a commit pending, a clear
       requested, the grace period running and both output streams stalled,
       a read, an op command and a header in the first cycle after it, and
       a reset during the sweep that follows a second one
     - Reset values, the op and headers taken only after the sweep, cookies
       under key zero
     - Reset
   * - ``grace_commits``
     - Twelve commits while failing ACKs arrive in every cycle
     - The commits that start or restart the grace period, and when it
       ends
     - Grace period
   * - ``ctrl_while_pending``
     - ``CTRL`` writes while a commit waits for the other bank, and a
       ``STICKY`` clear in the cycle of a time step
     - Commit and commit with clear refused, clear and key commit taken
       (the key refused), the time step flag kept
     - Bank commit, sticky flags

   * - ``opening_acks_counted``
     - Four flows each get a valid ACK and then an ACK with a wrong cookie
       while OPENING. After a commit puts the service in bypass mode, each
       gets the wrong ACK again. The failing-cookie and opening-drop
       counters are read after each group.
     - Four cookies valid, eight opening drops
     - Counters, mutant S30

   * - ``regmap_holes`` (formal)
     - Writes and reads at unaligned addresses, at the unused word of two
       service blocks and past the counters, and reads of the operand and
       command registers
     - Every hole access refused, operands read back as written
     - Register decode
   * - ``sw_insert_full`` (formal)
     - Nine valid cookies for eight ways, then a software insert of a new
       flow and one of a stored flow
     - Results full and updated, an overflow record
     - Refused software insert
   * - ``replace_last_subtable`` (formal)
     - Eight cookies fill the four sets, the server answers all flows but
       the two of the last sub-table, and a new flow arrives after their
       handshake timeout
     - One replacement release, in the last sub-table
     - Insert choice

The last three scenarios were added to close the proxy's coverage (see the
proxy's coverage document). In the coverage stage of ``make ci``, run by
``.ci/run`` on the tree of this document, every scenario above and the three
unit runs passed (82 passed, 0 failed), so ``dv/syn/known_failures.txt``
lists none. The flood trace took about 200 s to generate and 50 s to 90 s to
simulate in earlier runs on a machine shared with other builds.

State table coverage
--------------------

Every cell of the state table is reached by at least one scenario.
``python3 dv/syn/model/syn_cells.py`` lists the cells each scenario reaches,
and the table names one or two of them per cell. A cell with a condition
(protect, learning, cookie) is listed under each outcome. Scenarios in the
random and fuzz groups reach most cells as well. The cover points of the RTL
count every cell at the commit stage, with CLOSING split by how it was
reached, and their hits are in the proxy's coverage document.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Row
     - Column and outcome
     - Scenarios
   * - inbound SYN
     - no live entry: protect, otherwise
     - ``one_syn``; ``protect_to_bypass``
   * - inbound SYN
     - OPENING: protect, otherwise
     - ``state_table_cells`` (both)
   * - inbound SYN
     - OPEN, PASSTHRU
     - ``syn_on_open_and_closing``; ``state_table_cells``
   * - inbound SYN
     - CLOSING: protect, otherwise
     - ``spoofed_rst_and_syn``; ``syn_on_open_and_closing``
   * - inbound ACK-bearing
     - no live entry: valid, refused, grace pass, bad cookie, not protect
     - ``syn_then_ack``; ``full_sets``; ``grace_protect``; ``slot_wrap``;
       ``protect_to_bypass``
   * - inbound ACK-bearing
     - OPENING: valid cookie (same, other), otherwise (protect, not protect)
     - ``syn_ack_back_to_back``, ``cookie_replaced``; ``syn_then_ack``,
       ``state_table_cells``
   * - inbound ACK-bearing
     - OPEN, PASSTHRU
     - ``connection``; ``rst_each_phase``, ``grace_protect``
   * - inbound ACK-bearing
     - CLOSING: valid cookie, otherwise
     - ``spoofed_rst_and_syn``; ``syn_ack_back_to_back``
   * - inbound ACK-bearing
     - CLOSING by an RST: valid cookie, otherwise
     - ``state_table_cells``; ``state_table_cells``, ``rst_each_phase``
   * - inbound RST
     - no live entry: protect, otherwise
     - ``spoofed_rst_and_syn``; ``random_mix``
   * - inbound RST
     - OPENING, OPEN, PASSTHRU, CLOSING
     - ``rst_each_phase`` (each), ``spoofed_rst_and_syn``
   * - inbound other
     - no live entry: protect, otherwise
     - ``one_syn``; ``random_mix``
   * - inbound other
     - OPENING, OPEN, PASSTHRU, CLOSING, CLOSING by an RST
     - ``state_table_cells`` (each)
   * - outbound SYN-ACK
     - no live entry
     - ``protect_to_bypass``, ``random_mix``
   * - outbound SYN-ACK
     - OPENING, OPEN
     - ``connection``, ``synack_after_insert``
   * - outbound SYN-ACK
     - PASSTHRU, CLOSING, CLOSING by an RST
     - ``state_table_cells`` (each)
   * - outbound RST
     - no live entry
     - ``random_mix``
   * - outbound RST
     - OPENING, OPEN, PASSTHRU, CLOSING
     - ``rst_each_phase`` (each)
   * - outbound other
     - no live entry: learned, learn refused, untracked
     - ``grace_protect``; ``full_sets``; ``outside_source``
   * - outbound other
     - OPENING
     - ``state_table_cells``
   * - outbound other
     - OPEN and PASSTHRU with FIN handling, CLOSING, CLOSING by an RST
     - ``connection``, ``rst_each_phase``; ``fin_both_directions``;
       ``spoofed_rst_and_syn``
   * - every row
     - OPENING of a service in bypass or learn mode
     - ``state_table_edges``, ``state_table_back_to_back``

Target traces
-------------

The proxy's figures for floods, capacity, latency and stalls are measured on
two traces, defined here before anything was measured on them. Both are
built by ``dv/syn/model/syn_traces.py`` at the full size, on seeds 1, 2 and
3, and the figures are the plan's. A trace is run through the RTL in
``tb_top`` like a scenario, so every verdict, record and handshake of the RTL
is compared with the model's, and is then scored from its files by
``dv/syn/targets.py``. A figure counts as the RTL's only when the simulation
of that trace passed.

Both traces hold exactly 200,000 headers and present one header in every
cycle, from the first header to the last, with verdict ready and event ready
held high. On both, every header must be accepted in the cycle after the one
before it (200,000 consecutive cycles, so the input never stalls), and every
verdict must leave the block 23 cycles after its header was accepted
(``VERDICT_LATENCY``, the same for every header and within the limit of
32).

Flood trace
~~~~~~~~~~~

The time bus runs at 1 ms a cycle. One service (10.1.0.0/16, port 80) starts
in bypass mode, with ``SLOT_SEC`` at 1, ``GRACE_MS`` at 2,000 and the other
settings at their reset values. The trace contains:

* 8 established connections, opened while the service is in bypass mode,
  each sending 100 segments of 1,460 bytes each way with a window of one
  segment, so that they run for several thousand cycles,
* a commit 1,500 cycles after the first established connection starts,
  which puts the service into protect mode and starts the grace period,
* 1,000 legitimate connections that start at random cycles between 100 and
  160,000 cycles after the commit, from random clients of 198.51.0.0/16 to
  random servers of the service, with random options and 100 to 2,920 bytes
  each way,
* a flood that takes every cycle in which no endpoint packet is waiting.
  It is a random order of 152,000 spoofed SYNs and 31,000 ACKs, followed by
  further spoofed SYNs until the trace holds 200,000 headers. Every flood
  header comes from a random IPv4 source outside 10.1.0.0/16 and
  198.51.0.0/16, with a random source port, to a random server of the
  service at port 80. A spoofed SYN has a random sequence number and random
  options. A flood ACK has random sequence and acknowledgement numbers.

The scenario ``flood_trace`` of the specification's Flood scenario section is
a separate trace with the same minimums, a grace period of 3,000 ms and 50
servers, run on one seed in ``syn-test``.

The established and legitimate connections run closed-loop through the
model, the editor model and the endpoint models. A header is legitimate when
its flow is one of these connections, and every other header is a flood
header. A trace whose flood holds fewer than 150,000 SYNs or 30,000 ACKs is
not a flood trace and fails. The trace passes when all of these hold:

* every legitimate connection gets an OPEN verdict and completes at both
  endpoint models, with every byte in order at its stream offset, correct
  sequence and acknowledgement numbers, and both FINs,
* every established connection completes in the same way, and gets exactly
  one insert record with cause learned,
* every insert record carries the tuple of a legitimate or established
  connection, or of a flood ACK that got a valid cookie, so no spoofed SYN
  and no failing ACK writes the table,
* at most one flood ACK gets a valid cookie.

Capacity trace
~~~~~~~~~~~~~~

The time bus runs at 10 us a cycle, so the whole trace lies in the first
slot. One service (10.1.0.0/16, port 80) is in protect mode, ``CLOSE_MS`` is
2 and the other settings keep their reset values. A flow has a random IPv4
client outside 10.1.0.0/16, a random client port and a random server of the
service. It opens with a SYN, the ACK with its cookie (the valid handshake)
and the server's SYN-ACK, and closes with an inbound and then an outbound
FIN, which move its entry to CLOSING, so that it stops being live 2 ms
later. The headers of different flows are interleaved, and the headers of
one flow are a few cycles apart.

The first 11,469 flows (70% of 16,384, rounded up) fill the table. After
them every step opens one new flow and closes one open flow chosen at random,
so that 11,469 flows are always open and at least 70% of the entries are
live. The trace ends at 200,000 headers.

The handshakes of the held phase are the ACKs of the flows opened after the
fill. A handshake is refused when its verdict has reason table full. The
target is at most 0.1% of the handshakes of the held phase refused, on every
seed.

Target results
~~~~~~~~~~~~~~

``make syn-targets`` runs ``dv/syn/targets.py``, which generates the six
traces into ``build/syn_targets``, runs each on the full-size testbench and
prints every figure with met or missed. A run took 16.5 minutes of
processor time and 13 minutes of wall time with three jobs, so it stays out
of CI. ``--score-only`` scores the folders of an earlier run again. All six
traces passed on the RTL, so the figures below are the RTL's.

On every trace the 200,000 headers were accepted in 200,000 consecutive
cycles and every verdict left the block 23 cycles after its header, with
verdict ready held high.

.. list-table:: Flood trace
   :header-rows: 1

   * - Seed
     - Spoofed SYNs
     - Random ACKs
     - Legitimate connections opened and completed
     - Established connections learned once
     - Inserts by flood headers
     - Random ACKs admitted
   * - 1
     - 151,567
     - 30,907
     - 1,000 of 1,000
     - 8 of 8
     - 0
     - 0
   * - 2
     - 151,559
     - 30,894
     - 1,000 of 1,000
     - 8 of 8
     - 0
     - 0
   * - 3
     - 151,605
     - 30,923
     - 1,000 of 1,000
     - 8 of 8
     - 0
     - 0

.. list-table:: Capacity trace
   :header-rows: 1

   * - Seed
     - Handshakes held at 70%
     - Refused
     - Refused share
     - Refused in the fill
     - Open flows at the least
   * - 1
     - 33,119
     - 2
     - 0.0060%
     - 0
     - 11,468
   * - 2
     - 33,119
     - 1
     - 0.0030%
     - 0
     - 11,468
   * - 3
     - 33,119
     - 0
     - 0
     - 0
     - 11,469

Every target is met on every seed. The open flows fall to 11,468 on seeds 1
and 2 because a refused flow has no entry while the generator counts it as
open until it closes. The legitimate connections' endpoint results come from
the model's closed loop. The RTL returned the same verdict for every header,
so the endpoints would have seen the same packets from it.

Unit testbenches
----------------

Two units have a testbench of their own: the SipHash engine and the flow
table. Each drives its unit through the ports that the pipeline uses and
compares every output cycle by cycle with a reference of its own. The runs
are listed below. Each writes ``PASS`` or ``FAIL`` into
``build/unit/<run>/result.txt``, which the scenario runner reads with the
known failures. ``make syn-unit`` builds and runs them alone and fails on a
``FAIL``. ``UNIT_CFLAGS`` sets their C++ optimization, ``-O2`` unless given.

.. list-table::
   :header-rows: 1

   * - Run
     - Unit
     - Size
   * - ``syn_sip_full``
     - ``shm_syn_sip`` with its four ``shm_syn_sip_rounds``
     - full (the engine's ports do not depend on the size)
   * - ``syn_flow_full``
     - ``shm_syn_flow`` with its sub-tables, pipe and commit stage
     - full
   * - ``syn_flow_formal``
     - ``shm_syn_flow`` with its sub-tables, pipe and commit stage
     - formal

SipHash engine
~~~~~~~~~~~~~~

The testbench computes SipHash-2-4 itself from the message bytes of the
specification's layout. Before any item is driven this reference must
reproduce the vector printed in the appendix of "SipHash: a fast
short-input PRF". ``dv/unit/syn_sip/sip_vectors.py`` writes 256 vectors of
the model's hash into the build folder, and stops if the siphash24 package
gives a different result for any of them. Every vector must also agree with
the testbench's reference.

The flow hash of an item driven at S3 is expected exactly 14 cycles later and
its MAC exactly 16 cycles later. An output valid with no item due, or an item
due with no valid output, is a failure. Between valid outputs the flow hash
and the MAC must hold their values, so an output stage that loads for an
item without a hash or a MAC shows.

.. list-table::
   :header-rows: 1

   * - Sequence
     - Content
   * - Vectors
     - All 256 vectors back to back while the key stays, with a MAC on
       every item, then again with a MAC on half of them and random gaps
       of 1 to 4 cycles. The key changes only with the pipeline empty.
   * - Gaps
     - Two items at every distance from 1 to 18 cycles, each with or
       without a MAC
   * - Edges
     - Keys and messages of all zeros, all ones, alternating bits and
       counting bytes, which stress the carries of the round additions
   * - Random
     - 40,000 cycles in phases of 1,000 with their own key, item density
       and MAC share, and eight resets of 1 to 3 cycles that cut items in
       flight, some followed by an item in the first cycle after the reset

Flow table
~~~~~~~~~~

The testbench package holds a sequential model of the flow table written
from the specification: lookup by fingerprint and liveness at the item's own
millisecond time, the insert order, refusal and overflow records, expiry and
refresh, every cell of the state table, scan, clear and init ops and the
software ops. The model takes the items in order, one at a time, so it keeps
no pipeline and the forwarding of the unit must make its results equal.

Every item is driven at S17 (context, lookup and flow hash) and two cycles
later at S19 (item info, MAC and timeouts). Empty stages carry random values.
At S21 the testbench compares the decision of every header, the valid
records in lane order with their tuple flags, the software response, the
refusal and the change of occupancy. After each reset the init ops write
every set, and the model counts any read of a set before its init op.

.. list-table::
   :header-rows: 1

   * - Sequence
     - Content
   * - Distance
     - Handshakes, FIN, reads and deletes of one flow, and RST, learning
       and deletes of flows that share its sets, with 0 to 5 idle cycles
       between consecutive items
   * - Chain
     - One connection with every header in consecutive cycles: SYN, ACK
       twice, SYN-ACK twice, data both ways, SYN on OPEN, FIN from both
       sides, RST from each side, a new cookie on CLOSING and return from
       an RST-reached CLOSING
   * - Software
     - Read and delete of an absent flow, proxied and learned insert,
       rewrite in place, read and delete
   * - Own expired way
     - The flow's own expired way is reused while invalid ways are free in
       its candidate sets, followed by a scan pass
   * - Full sets
     - All four candidate sets filled by cookie and learning inserts, then
       refused header, learning and software inserts with one overflow
       record in the millisecond, and an expired way replaced
   * - Scan and clear
     - Expiry in each phase, scan passes before and after the timeouts,
       then a clear pass
   * - Random
     - 60,000 cycles in phases of 2,000 with their own density, flow pool,
       modes, cookie validity, FIN share, software and scan ops, timeouts,
       millisecond step and grace flag, a clear pass and a jump to within
       300 ms of the millisecond wrap, and four resets in mid-traffic

A run fails unless every cell of the state table (seven rows by five
columns) and every case that the model names was reached, and unless the
youngest older item that changed a set this item reads was found at every
distance from 1 to 6 at least 20 times. Distances 1 to 4 are served by the
forwarding of the unit and distances 5 and 6 by the RAM.

The testbench sees the ports only, so it does not check that a header which
changes nothing leaves the RAM write port idle.

Results
~~~~~~~

The figures below are from ``make syn-unit`` with seed 1 on the tree of this
document.

.. list-table::
   :header-rows: 1

   * - Run
     - Checks passed
     - Checks failed
     - Items
     - Items at distance 1, 2, 3, 4, 5, 6
   * - ``syn_sip_full``
     - 105,372
     - 0
     - 26,754 (9,438 with a MAC)
     - not counted
   * - ``syn_flow_full``
     - 547,636
     - 0
     - 97,492
     - 4,558, 3,785, 3,187, 2,730, 2,324, 2,039
   * - ``syn_flow_formal``
     - 280,745
     - 0
     - 43,432
     - 4,863, 4,057, 3,364, 2,933, 2,494, 2,171

Mutants
-------

The proxy's mutant table ``dv/syn/mutants.tsv`` holds 30 one-line faults.
They are deliberate test bugs, applied only to copies of the tree and never
part of the product. They follow the rules of the scan detector's table
(see Shamisen-SCD verification, Mutants): a line is drawn when it carries an
operator of the fixed list, its first operator is swapped, the class column
is set by reading the line, the table was committed before any run, a row
leaves it only when it does not build or its line is gone, and later draws
only add rows.

The first draw was made by ``dv/mutants/draw.py --block syn`` with the seed
``shamisen-syn``. It draws from the proxy's units (``rtl/shm_syn_*.sv``
except the package, which holds types and constants). Declarations and
lines that name only parameters and loop indices are left out, because
their faults either stop the build at elaboration or change no logic. A
line goes to the control pool when the keyword rule or the list of decision
words of the data-only draws matches it, and to the data pool otherwise.
Each pool gives 15 rows, shared over the units in proportion to their lines
of logic by largest remainder. A unit with fewer lines in a pool than its
share gives the rest to the other units by the same rule. Within a unit the
lines are taken in the order that ``shuf`` gives them from the seed. A drawn
line that reads as the other class is passed over (``--pass-over``) and the
next line of the same pool is taken. Sixteen lines were passed over, and
the table's header names them with the seed and the rule, so the draw can be
repeated from the table alone.

.. list-table::
   :header-rows: 1

   * - Rows
     - Change
   * - S14
     - Left the table. Its fault selects ``valid_r[0]`` in the stage load of
       ``shm_syn_top``, which is out of range, and the testbench build stops
       on the warning.
   * - S31
     - Added by ``--add --control-only --count 1 --seed shamisen-syn-2`` with
       the same pool and passed-over lines. It reads as control.

The table holds 30 rows, 15 control and 15 data, over nine units: five in
``shm_syn_cfg``, ``shm_syn_flow`` and ``shm_syn_top``, four in
``shm_syn_decide`` and ``shm_syn_flow_commit``, three in
``shm_syn_class``, two in ``shm_syn_cfg_regs`` and ``shm_syn_age`` and one
in the SipHash engine. That row (S06) was drawn in ``shm_syn_sip`` and
follows its line into ``shm_syn_sip_rounds``, which now holds the rounds.
The five rows of ``shm_syn_cfg`` (S01, S02, S16, S17 and S18) likewise
follow their lines into ``shm_syn_cfg_count``, which now holds the
counters.
Four of the five rows of ``shm_syn_flow`` follow their lines into the units
of the flow table: S11 (the read enable) into ``shm_syn_flow_table``, and
S12, S25 and S26 (the refused flag and the two reset values) into
``shm_syn_flow_pipe``. S24 stays in the fingerprint function of
``shm_syn_flow``.

Every row names ``top:syn`` as its test. ``make syn-mutants``
(``dv/mutants/run.py --block syn``) copies the committed tree once per row
into ``build/syn_mutants``, applies the fault, builds the formal-size
testbench split by module at ``-O1`` and runs the formal-size scenarios,
smallest first, up to the first failure. Only a row that survives them gets
the full-size build and then every scenario. A row is killed by any
failing scenario, including an assertion or the cycle watchdog. A build
error or a wall-clock time-out is no kill. ``dv/syn/mutant_waivers.txt``
takes at most two rows shown to be equivalent and
``dv/syn/known_survivors.txt`` takes survivors that stay as known issues.
Both are empty. ``SYN_MUTANT_ARGS="--only S01 S02"`` runs part of the table.

The draw first gave the rows of ``shm_syn_sip`` the engine's unit testbench
and those of ``shm_syn_flow``, ``shm_syn_flow_commit`` and
``shm_syn_decide`` the flow table's unit testbench at both sizes. On a
shared machine at a load average of about 40, preparing the three unmutated
unit runs took 1,072 s of wall time, and the first flow row then took
440 s. The same 13 rows on the top-level scenarios took 264 s of wall time
together, and a formal-size scenario killed each of them. The test column
was therefore set to ``top:syn`` for every row before the complete run. The
unit testbenches stay available to the runner (``unit:syn_sip`` and
``unit:syn_flow``).

In ``make ci`` the stage ``syn-mutants`` starts after ``syn-test`` and the
coverage stages, and takes the scenarios that ``syn-test`` generated in
``build/syn_tests``. Once a proxy coverage stage sets ``SYN_COV_DIR`` and
``syn-test`` is no longer a stage of its own, the mutant stage takes the
scenarios from ``$(SYN_COV_DIR)/tests`` and waits for the coverage stages
only (``dv/syn/mutants.mk``).

The complete table was run with ``make syn-mutants
SYN_MUTANT_ARGS="--stimulus build/syn_tests --jobs 2"`` after the runner of
``syn-test`` had generated the scenarios there, as in ``make ci``, two rows
at a time on the machine described above at a load average near 30. All 30
rows were killed, 26 of them by a formal-size scenario. The run took 460 s
of wall time and 298 s of processor time (the runner and every process it
waited for), without the scenario generation, which in ``make ci`` belongs
to ``syn-test``.

.. list-table::
   :header-rows: 1

   * - Killed by
     - Rows
   * - ``key_commit``
     - S03, S04, S05, S06, S09, S10, S11, S20, S22, S28, S29
   * - ``first_millisecond``
     - S01, S02, S12, S17, S18
   * - ``clear_in_traffic``
     - S08, S23
   * - ``expiry_each_phase``
     - S07, S31
   * - ``fuzz_formal_1``
     - S25, S26
   * - ``fin_both_directions``
     - S21
   * - ``fuzz_formal_3``
     - S27
   * - ``refusals``
     - S19
   * - ``reset_edges``
     - S13
   * - ``regmap`` (full size)
     - S15
   * - ``slot_wrap`` (full size)
     - S16
   * - ``sw_during_init`` (full size)
     - S24
   * - ``opening_acks_counted`` (full size)
     - S30

S30 survived every scenario in the first run, and the 20 edge scenarios from
``rst_on_opening`` on, added later, also pass on it. It moves the write of
the mode field in the tail stage of ``shm_syn_top`` out of range, so that
field keeps its random initial value. The field reaches only the
failing-cookie counter, which counts an ACK that meets an OPENING entry of a
protected service, and no scenario read that counter after such an ACK. The
scenario ``opening_acks_counted`` (``dv/syn/model/syn_kills.py``) reads it
after four such ACKs in protect mode and again after four in bypass mode. A
stale mode miscounts one of the two groups whatever its value, so the
scenario kills S30 for any initial state. It passes on the design.

Proofs
------

The proofs run SymbiYosys on the whole of ``shm_syn_top`` at the formal size
(``SHM_SYN_SIZE_FORMAL``): four sub-tables of one set by two ways with 16-bit
fingerprints. At this size every flow reads set 0 of all four sub-tables and
has the same fingerprint in each, and the RAM wrapper holds the sub-tables in
flops. The harness ``shm_syn_formal`` instantiates the top with every input
free and reaches internal signals by hierarchical reference. It changes no
port or behaviour of the RTL, which is read with ``SYNTHESIS`` defined.

The reference, ``shm_syn_shadow``, holds the table as a sequential machine
does: a copy of every row, written with every table write at S21. The item
at S20 must see that copy with the write of the item one ahead (at S21 in
the same cycle) applied, because every older item has written already. From
the copy the reference derives what the commit stage works from: the rows
read, for each way the match (valid and same fingerprint) and liveness at
the item's own millisecond time, the refresh figure of the way it hits, the
hit entry and whether every candidate way is live. The same module keeps,
for every way, the insert records minus the release records, and the wait of
every expired entry. ``shm_syn_props`` instantiates it again and states the
properties as concurrent assertions. It is bound into ``shm_syn_top`` in
every proxy scenario through ``dv/syn/tb/tb.f``.

Starting state
~~~~~~~~~~~~~~

The groups below start warm. Reset is asserted in the first cycle only, so every
control register and valid bit starts in its reset state. The scripts cut
the initialization counter and its done flag, which the harness holds at
their final values, so no initialization item runs and the table keeps
arbitrary contents. In the first cycle after reset the table is constrained
only by the invariants that the design keeps: the reference copy equals the
table, no two valid ways hold one flow, and every valid entry has a phase of
OPENING, OPEN or CLOSING, an OPENING entry is proxied with both FIN flags
clear, and no OPEN entry has both FIN flags set.

Data is narrowed, because the solvers cannot carry 32-bit times and 64-bit
hashes through these depths. The flow hash has its upper 61 bits zero, so
eight fingerprints make every way of the table match or differ. The
millisecond time is below 64, every timeout is 1 to 63 ms and every expiry
in the starting table is below 128. Live, expired and refreshed entries are
all reached with these values. A restriction removes behaviour, so a pass
holds for the restricted values only.

Cuts and assumptions
~~~~~~~~~~~~~~~~~~~~

A cut replaces a signal by a free value in every cycle. A cut only adds
behaviour, so a pass also holds for the real logic, while a failure has to be
checked against it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Groups
     - Signals cut
   * - syn_forward, syn_expiry, syn_flows, syn_records, syn_scan,
       syn_schedule
     - The configuration outputs of ``shm_syn_cfg`` (both banks, active
       bank, key, slot length, grace start and length, clear request,
       software command and pending flag, scan interval) and the
       initialization counter and done flag
   * - syn_forward, syn_expiry, syn_flows, syn_records, syn_scan
     - Every input of ``shm_syn_flow`` (item valid, context, lookup flag and
       flow hash at S17, item info and MAC at S19, the three timeouts), so
       any sequence of items enters at S17 and the stages in front of it
       drop out
   * - syn_flows, syn_records, syn_scan
     - The rows, valid bits, matches, liveness and refresh figures that the
       commit stage works from, and the offset, reset value and cookie
       compare prepared for ``shm_syn_decide``. The harness replaces them
       by the reference, which syn_forward and syn_expiry prove.
   * - syn_schedule
     - The flow hash and MAC of ``shm_syn_sip``, the item info, message and
       tuple that leave ``shm_syn_class``, the event FIFO count and loss
       count, and the millisecond clock, tick and step of the time base

The cut values keep what the real units guarantee. Every timeout seen by
the flow table is at least 1 ms and the scan interval is 4 to 2,048. The
millisecond clock, and in the flow groups the time of each item entering at
S17, stays or moves on by one per cycle. No initialization item enters after
the warm start. The item info of a header agrees with its lookup flag at
S17: a header is looked up exactly when its row is not none, a spoofed header
is not looked up, outbound exactly for the outbound rows, mode bypass when
not looked up, the MAC needed exactly for an inbound SYN or ACK-bearing row
of a protected service, learning only when looked up, and an inbound ACK row
is ACK-bearing. A software op is looked up with a valid op code and no MAC,
and a scan op carries zero info. When the configuration is not cut, the
harness assumes the AXI4-Lite rule that an address or write request stays,
unchanged, until it is taken. When the flow inputs are not cut, a
descriptor that is offered stays, unchanged, until it is taken.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 13 8 22 57

   * - Group
     - Property
     - Assertion
     - Statement
   * - syn_forward
     - P1
     - ``f_forward_reads``, ``f_forward_rows``
     - The item at S20 reads the sub-tables that its kind gives (all four
       for a header or software op that is looked up, the scanned one for a
       scan op) and works from the reference row of each, with the write at
       S21 applied.
   * - syn_expiry
     - P1
     - ``f_forward_ways``, ``f_forward_full``
     - For every way, the match of a looked-up item and the liveness at the
       item's own time equal the reference. The refresh figure of a hit way
       is the reference rule (``expiry - now`` below ``T - T/8`` for the
       timeout of the entry's phase, never for OPENING). The table counts as
       full exactly when every way read is live.
   * - syn_expiry
     - P1
     - ``f_forward_value``
     - For a hit on an OPENING entry, the offset (sequence number minus the
       stored value), the reset value (stored value plus one) and the cookie
       compare are those of the reference entry. The state table reads them
       for an OPENING entry only.
   * - syn_expiry
     - P4
     - ``f_hit_live``, ``f_hit_entry``
     - A looked-up item finds its flow exactly when the reference holds it
       in a valid way that is live at the item's own millisecond time, and
       then finds that entry.
   * - syn_flows
     - P3
     - ``f_flows_once``, ``f_table_once``
     - Every valid way written at S21 holds a flow that no other valid way
       of its candidate sets holds after the write, and no two valid ways of
       the reference table hold one flow.
   * - syn_records
     - P7
     - ``f_records_pair``
     - For every way, the insert records that leave S21 minus the release
       records equal the way's valid bit after the write of the same cycle,
       at every way that a record or a write touches. The count starts at
       the valid bits of the starting table.
   * - syn_scan
     - P4
     - ``f_scan_clears``
     - A scan op at S20 clears, by the write at S21 in the next cycle, every
       way of its set that the reference holds valid and not live at the
       scan op's own time.
   * - syn_schedule
     - P4
     - ``f_scan_visit``
     - After a scan op of a sub-table is injected at S0 (and after reset),
       the next scan op of that sub-table is injected within 4 x
       ``SCAN_INTERVAL`` + W - 1 cycles while the release premise holds, with
       W = min(16, ``SCAN_INTERVAL`` - 3) and the largest interval in force
       since the previous visit.
   * - syn_schedule
     - P4
     - ``f_pipe_valid``, ``f_pipe_item``
     - Every item reaches S20 exactly 20 cycles after S0, with the kind,
       scan position and millisecond time that it took at S0.

The release bound of the specification (one pass plus 35 cycles) is proved
in parts. An end-to-end check would need about 40 cycles of the whole
pipeline, far beyond the 9 to 11 cycles that the P1 groups reach on the flow
table alone, so it is not run as a proof. Let an entry first be
expired in cycle e, and let x be the last scan op of its sub-table injected
before e (or reset). By ``f_scan_visit`` the next one is injected in a cycle
y with e <= y <= x + 4 x ``SCAN_INTERVAL`` + W - 1. By ``f_pipe_item`` it is
at S20 in y + 20 with a millisecond time no earlier than that of cycle e, so
the entry is still not live at it. By ``f_forward_rows`` and
``f_forward_ways`` it sees the entry as the reference holds it, and by
``f_scan_clears`` it is released by the write at S21 in y + 21, which is at
most e + 4 x ``SCAN_INTERVAL`` + W + 19 cycles, the bound with W = 16. An
entry changed by an older item in the meantime is released earlier.

In simulation the same bound is checked end to end by ``p_release_bound``
and ``p_release_lag`` of ``shm_syn_props``. The reference keeps the wait of
every way, the premise (no run of accepted headers or software ops longer
than 15 cycles or than ``SCAN_INTERVAL`` - 4, at most 18 records in the
event FIFO whenever a scan op is due) and the largest scan interval, and
reports an entry that waits past e + 4N x ``SCAN_INTERVAL`` + 35, or past
the lag form with W, while the premise has held since e. It does so only at
the formal size, because a wait per way of the full table in every cycle
would slow every scenario. The other assertions of ``shm_syn_props`` run at
every size: ``p_forward_reads``, ``p_forward_rows``, ``p_forward_ways``,
``p_forward_full`` and ``p_forward_value`` (P1), ``p_flows_once`` (P3),
``p_hit_live`` and ``p_hit_entry`` (P4) and ``p_records_pair`` (P7). At the
full size ``p_flows_once`` rebuilds the flow hash of every written way from
its place and fingerprint and looks into the candidate sets of that flow.

Proof results
~~~~~~~~~~~~~

``make syn-formal`` runs every group and fails when any group fails, errs or
times out (``formal/verdict.py``), unless it is listed in
``formal/known_failures.txt``. Each ``.sby`` file states its depth and sets
a time-out of 1,200 s. A clocked assertion is evaluated on the values of the
cycle before, so a depth of N cycles checks cycles 0 to N - 2. An item that
enters the flow table at S17 in cycle 1 is at S20 in cycle 4 and writes at
S21 in cycle 5. A read at S17 sees the writes of items five or more ahead
through the table and the nearer ones through forwarding, so an item at S20
in cycle n follows n - 4 items in a row.

.. list-table::
   :header-rows: 1
   :widths: 13 8 16 37 13 13

   * - Group
     - Property
     - Engine
     - Depth, and why it is enough
     - Processor time
     - Result
   * - syn_forward
     - P1
     - smtbmc bitwuzla
     - 11 cycles. The item at S20 in cycle 9 follows five items in a row,
       so the rows are checked at every forwarding distance (1 to 4) and at
       the first distance served by the table (5).
     - 145 s
     - Pass
   * - syn_expiry
     - P1, P4
     - smtbmc bitwuzla
     - 9 cycles. The item at S20 in cycle 7 follows three items, so the
       figures are checked behind writes at distances 1 to 3. Distances 4
       and 5 are not reached (see below).
     - 252 s
     - Pass
   * - syn_flows
     - P3
     - smtbmc bitwuzla
     - 12 cycles: seven commits in a row from any starting table that the
       invariants allow. The commit works from the reference rows, so one
       commit of each kind already meets every table that the invariants
       allow.
     - 90 s
     - Pass
   * - syn_records
     - P7
     - smtbmc bitwuzla
     - 10 cycles: five commits in a row from any starting table that the
       invariants allow, with records from cycle 5 on. A run of 12 cycles
       timed out at 1,200 s.
     - 101 s
     - Pass
   * - syn_scan
     - P4
     - smtbmc bitwuzla
     - 12 cycles, as syn_flows. One scan op at S20 meets every starting
       table.
     - 20 s
     - Pass
   * - syn_schedule
     - P4
     - smtbmc bitwuzla
     - 24 cycles. At an interval of 4 the visit bound is 16 cycles, so the
       check reaches the first visit of every sub-table after reset and the
       following one of the first sub-tables. Longer intervals are not
       reached. Items accepted in cycles 1 and 2 reach S20 in the depth.
     - 52 s
     - Pass

Each processor time is that of one group in one run of ``make syn-formal``
with three groups at a time on a shared host with a load average of 11 to 20
on 8 cores. The run reported six groups passed and none failed, in 379 s of
wall time for the longest group (syn_expiry). With all P1 checks in one
group, smtbmc bitwuzla reached 10 of 11 cycles and abc bmc3 fewer before the
time-out of 1,200 s, so the rows and the figures run as two groups.

To show that each group reaches the logic it is meant for, the deliberate
test bugs below were each applied to a copy of the RTL, never to the
product, and the group was run on the copy with its own script.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - File
     - Test bug
     - Group
     - First failure
   * - ``shm_syn_flow_commit.sv``
     - The commit stage ignores the row written by the item one ahead
       (``row[t] = i_row[t]``)
     - syn_forward
     - ``f_forward_rows``, 6 cycles
   * - ``shm_syn_flow_commit.sv``
     - An insert never reuses the flow's own expired way
       (``insert_ways = choice_ways``)
     - syn_flows
     - ``f_flows_once``, 6 cycles
   * - ``shm_syn_flow_commit.sv``
     - A replaced entry gets no release record
       (``candidate_valid[RELEASE] = release_hit``)
     - syn_records
     - ``f_records_pair``, 6 cycles
   * - ``shm_syn_flow_commit.sv``
     - A scan op releases only during a clear pass
       (``(i_ctx.clear)`` for ``(i_ctx.clear || !live[t][w])``)
     - syn_scan
     - ``f_scan_clears``, 6 cycles

The groups leave these open:

* Every group is bounded and none is proved for all depths. The figure
  checks of syn_expiry do not reach writes four or five items ahead,
  although syn_forward checks the rows there and the unit testbench of the
  flow table counts every distance from 1 to 6.
* syn_flows, syn_records and syn_scan assume the rows and figures that
  syn_forward and syn_expiry prove, to depths of 11 and 9 cycles, while they
  run to 10 and 12 cycles.
* The event FIFO is cut, so records are paired as they leave S21, not at
  the event port. At the port the pairing is checked in simulation only
  (``tb_syn_records``).
* The release bound holds as the composition above. syn_schedule reaches
  one visit gap at an interval of 4 only, and the end-to-end check runs in
  simulation at the formal size only.
* No group keeps ``shm_syn_class`` or ``shm_syn_sip``. The flow groups also
  cut the pipeline in front of S17, so the relations between items that it
  gives are assumed, not proved, except the delay from S0 to S20 in
  syn_schedule.

Order, commit, phase and cookie groups
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make syn-formal`` runs the groups below on the harness ``shm_syn_formal``
at the formal size. The order, commit, phase and cookie groups check the
assertions of ``shm_syn_phase_props`` by k-induction from reset, so each
proof holds for every depth. Each ``.sby`` file picks its group of assertions
with the macro ``SYN_PHASE_CHECKS``, which sets the parameter ``CHECKS``.
Every one of these groups cuts the flow hash and the MAC at the
outputs of ``shm_syn_sip``, the item info, message and tuple at the S3
outputs of ``shm_syn_class`` (with the relations that the harness assumes),
the event count and the millisecond time (which stays or moves on by one).
The processor times were measured by the group rule of ``make syn-formal``
(``make build/syn_formal/<group>.result``) on the shared host.

.. list-table::
   :header-rows: 1
   :widths: 12 40 12 24 12

   * - Group
     - Properties and what else is cut
     - Engine
     - Depth and why it is enough
     - Result (processor time)
   * - syn_order
     - A header accepted in cycle t reaches the verdict stage in cycle
       t + 23 and nothing else does, the verdict FIFO never overflows, every
       verdict carries the number of verdicts taken before it, and no
       verdict leaves while no header is owed. The inductive figures tie the
       headers owed to the pipeline and the FIFO and number every stage and
       FIFO entry. The configuration and the flow table's decision (every
       verdict field but the sequence number) are cut.
     - smtbmc bitwuzla
     - Unbounded, induction over 2 cycles.
     - Pass, 133 s
   * - syn_commit
     - Every item carries the bank that was active at its S0, the
       active bank changes only to a bank that no item in S1 to S21 took, a
       bank in use keeps its contents, the grace period starts only with a
       bank change, and the key changes only while the table is empty and
       every service of the banks in use is disabled or in bypass mode. The
       register block, the AXI4-Lite slave and the commit logic are kept,
       and only the values written into the shadow registers are cut, with
       the occupancy steps and software results of the flow table.
     - smtbmc bitwuzla
     - Unbounded, induction over 2 cycles.
     - Pass, 29 s
   * - syn_phase
     - A write leaves a proxied entry in OPEN only when the item's live
       entry was OPENING and the header is an outbound SYN-ACK, when it was a
       CLOSING entry without both FIN flags and the header is no RST and no
       inbound SYN, or for a software insert. A write leaves an entry in
       OPENING only for an inbound ACK-bearing header of a protected service
       whose cookie is valid against the cut MAC, and creates a learned
       entry only for an outbound header or a software insert. The
       configuration is cut. The group assumes that at most one way of the
       rows at S20 holds the item's flow (``a_one_match``), which is the
       no-flow-twice property of syn_flows.
     - smtbmc yices
     - Unbounded, induction over 3 cycles.
     - Pass, 18 s
   * - syn_cookie
     - The cookie result at S20 is true exactly for a header whose MAC
       was computed and whose acknowledgement number minus one agrees with
       the low 23 bits of its own cut MAC, the cookie of a SYN is its slot
       parity, option byte and the low 23 bits of the MAC, and a SYNACK
       verdict of a header with a MAC carries that cookie. The configuration
       is cut.
     - smtbmc yices
     - Unbounded, induction over 3 cycles.
     - Pass, 18 s

Because the MAC is cut, syn_cookie proves the decision on whatever MAC the
engine gives and says nothing about the MAC message (the slot that the
cookie's parity picks, the option byte of an ACK), which the SipHash unit
testbench and the scenarios check against the model. syn_commit does not
check the register decode, which the scenarios check at the register
ports. The two assertions of ``shm_syn_phase_props`` that run in
simulation only are named under Testbench.

Limits
------

These are left open by the current scenarios.

* The slot counter cannot reach 2^32 within a simulation, so only the
  previous slot of slot 0 is checked at the ports (``slot_wrap``), not the
  step from 0xFFFFFFFF to 0.
* The flood fills every cycle, so no scan op runs during the flood trace.
  Its entries are released only after the last header.
* The flows of the capacity trace carry no data, and all their cookies are
  made in slot 0.
* The scenario ``flood_trace`` runs one seed.
* The endpoint models send no data on the handshake ACK and keep a fixed
  window, so the consumed data of an OPEN is only the first segment that a
  client sends before the server has answered.
* No scenario makes a counter wrap, which takes 2^16 events at the formal
  size, and none loses an overflow record at the event FIFO.

Three consequences of the state table came up while the scenarios were
written. The specification allows them, and the scenarios avoid them.

* A client's first segment or handshake ACK carries a valid cookie for two
  slots. A late retransmission of it that meets the flow's CLOSING entry
  reuses the way as a new connection, so the server gets a SYN for a closed
  connection and the flow's remaining packets are dropped as opening. An
  endpoint with a timeout shorter than its queueing delay did this in
  ``one_flow_every_cycle`` before the endpoint model backed off.
* A flow whose server sends nothing for the whole grace period is not
  learned and is dropped as a bad cookie afterwards. A grace period of 300
  ms lost a stalled flow in ``service_added_and_drained``, which now uses
  2,000 ms.
* An inbound RST of the exact tuple releases an OPENING entry, so a spoofed
  RST can cancel a handshake in progress. The client's next segment, with
  the same cookie, opens the flow again while the cookie is valid.
  ``rst_on_opening`` runs this with scripted headers. A server's SYN-ACK
  that arrives before that segment finds no entry and passes to the client
  untranslated, which the endpoint models count as an error, so no
  closed-loop scenario runs it, and ``random_mix`` keeps its spoofed headers
  off the exact tuples of its connections.

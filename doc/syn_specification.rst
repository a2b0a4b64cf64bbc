SYN-cookie proxy specification
==============================

The SYN-cookie proxy (``shm_syn_top``) protects TCP services behind a switch
or SmartNIC from SYN floods. It answers every client SYN of a protected
service with a SYN-ACK whose initial sequence number is a cookie, and keeps
no state for it. Only a client that returns a valid cookie in its ACK gets a
flow entry. The proxy then opens the connection to the server on the
client's behalf and, for the life of the flow, supplies the offset that maps
the server's sequence numbers to the client's.

The block makes no packet edits. It returns one verdict per header, in order
and at a fixed latency, and a packet editor downstream carries out the
verdict's action with the numbers the verdict supplies. The ports, the
descriptor, the verdict, the records and the registers are defined in the
proxy's interface document.

The proxy is one pipeline in one clock domain (333 MHz). Every cycle it takes
at most one item: a header, or a maintenance op (initialization write, scan
op, software op). Every change of table state happens at one commit stage in
item order, and forwarding gives each item the writes of every older item, so
the block behaves exactly like a sequential machine that handles one item at
a time in acceptance order. Headers always win the pipeline head and
maintenance uses free cycles only. The input is closed only during
initialization and after verdict backpressure.

Services and direction
----------------------

A service is one entry of the 16-entry service table: enable, mode (bypass,
learn or protect), family, server prefix (IPv4 /0 to /32, IPv6 /0 to /128),
server port range (low and high, inclusive), and the MSS and window scale
that the proxy's SYN-ACK advertises for the servers. An address matches a
service when the service is enabled, its family equals the header's family
and the first ``prefix_len`` bits of the address equal those of the prefix. A
port matches when it lies in the range. Where several services match, the
lowest index is taken.

Every ingress port is outside (client side) or inside (server side). Ports 0
to 255 take their class from a bit per port, and ports 256 and above are
outside.

A header is a TCP header when its protocol is 6 and its TCP-present bit is
set. Non-TCP headers, and TCP headers without a TCP header (non-first
fragments), are unprotected. A TCP header is classed as follows, in this
order:

#. From an outside port, with destination address and port matching a
   service: inbound, with that service.
#. From an outside port, with source address and port matching a service:
   spoofed. It is dropped with reason spoofed.
#. From an inside port, with source address and port matching a service:
   outbound, with that service.
#. Otherwise unprotected.

An unprotected header passes with reason unprotected, and a spoofed header is
dropped. Neither makes a hash or a table access. The spoofed rule holds for
every enabled service whatever its mode, so no outside host can act as a
server.

The flow of a protected header is the normalized tuple (client address,
server address, client port, server port). The client is the source of an
inbound header and the destination of an outbound one. IPv4 addresses are
written as IPv4-mapped IPv6 addresses (``::ffff:a.b.c.d``), so every tuple
is 36 bytes. The service index is not part of the flow.

Header rows
-----------

The flags select the row of the state table. FIN is flag bit 0, SYN bit 1,
RST bit 2 and ACK bit 4. A header is ACK-bearing when ACK is set and SYN and
RST are clear.

.. list-table::
   :header-rows: 1

   * - Row
     - Direction
     - Flags
   * - inbound SYN
     - inbound
     - SYN set, ACK and RST clear
   * - inbound ACK-bearing
     - inbound
     - ACK set, SYN and RST clear
   * - inbound RST
     - inbound
     - RST set
   * - inbound other
     - inbound
     - every other combination (no SYN, ACK or RST, or SYN with ACK)
   * - outbound SYN-ACK
     - outbound
     - SYN and ACK set, RST clear
   * - outbound RST
     - outbound
     - RST set
   * - outbound other
     - outbound
     - every other combination

Modes and the grace period
--------------------------

The matched service gives the header its mode. Cookies are issued and
checked only for services in protect mode. Learning is active for a service
in learn mode, and for a service in protect mode while the grace period
runs. The grace period starts at every commit that puts a service into
protect mode or changes the enable, family, prefix, prefix length or port
range of a service that is in protect mode after the commit, and lasts
``GRACE_MS`` of the committed bank. The grace flag is set from the cycle in
which the committed bank becomes active, and is clear again from the cycle in
which the millisecond clock has advanced ``GRACE_MS`` times since then, so a
``GRACE_MS`` of 0 starts no grace period.
A new start replaces a running grace period, and a commit that would start one
with a ``GRACE_MS`` of 0 ends it. Every item samples the grace flag at S0.

In bypass mode no cookie is issued and nothing is learned, but the table is
still looked up, so flows already tracked stay translated until they close or
expire.

Cookies
-------

Every hash of the proxy is SipHash-2-4 under one 128-bit key. A cookie is 32
bits:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - Slot parity, bit 0 of the slot number the MAC was made with
   * - 30:28
     - MSS index
   * - 27:24
     - Window scale, 0 to 14, or 15 for none
   * - 23
     - SACK permitted
   * - 22:0
     - Bits 22:0 of the MAC

Bits 30:23 are the option byte. For a SYN, the initial sequence number is the
SYN's sequence number. The MSS index is the highest table index whose entry
is not above the client's MSS option, and 0 when the option is absent or no
entry qualifies (software keeps the MSS table ascending, so that is the
largest entry not above the MSS). The window scale is the client's shift
clamped to 14, or 15 when the option is absent. SACK permitted is copied. The
slot is the item's current slot number.

For an ACK-bearing header the cookie is the acknowledgement number minus one
and the initial sequence number is the sequence number minus one. When the
cookie's parity equals bit 0 of the current slot number the MAC is made with
the current slot, otherwise with the previous slot (current minus one,
modulo 2^32). The cookie is valid when bits 22:0 of the recomputed MAC equal
its bits 22:0. The option byte and the parity are covered by the MAC, so a
cookie is valid only for the same flow, initial sequence number and options,
in its own slot and the next one.

The slot number is a 32-bit counter that is zero after reset. It advances
by one on the millisecond tick at which the current slot length
(``SLOT_SEC`` x 1,000 ms, 1 to 64 seconds) has elapsed since the last
advance, or since reset for the first one. The first slot has the reset
length of 8 seconds. At every advance the next length is taken from the
active bank, so a new ``SLOT_SEC`` applies from the next advance and a
commit never moves the slot of a cookie already issued. Every item samples
the slot number at S0.

SipHash messages
----------------

Keys and messages are byte strings as in the SipHash paper: byte i of the key
is ``KEY[8i+7:8i]``, so k0 is ``KEY[63:0]`` and k1 ``KEY[127:64]``, and each
64-bit message word is read little-endian from eight message bytes. The
message bytes are:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 15
     - Client address, network byte order (byte 0 is address bits 127:120)
   * - 16 to 31
     - Server address, network byte order
   * - 32, 33
     - Client port, network byte order
   * - 34, 35
     - Server port, network byte order
   * - 36 to 39
     - MAC only: initial sequence number, network byte order
   * - 40
     - MAC only: option byte (cookie bits 30:23)
   * - 41 to 44
     - MAC only: slot number, network byte order

The flow message is bytes 0 to 35 and the MAC message bytes 0 to 44. The
last word of each carries the message length (36 or 45) in its top byte, as
SipHash pads. Both messages therefore share their first four words, and the
engine runs eight shared rounds and then two branches: the flow branch
absorbs word 4 and finalizes (6 rounds, 14 in all), and the MAC branch
absorbs words 4 and 5 and finalizes (8 rounds, 16 in all). The output is
``v0 ^ v1 ^ v2 ^ v3`` after finalization.

The flow hash h gives each sub-table t its set index ``h[B(t+1)-1:Bt]``,
where B is the number of set index bits (10 at the full size). The
fingerprint that sub-table t stores is the lowest F bits (54 at the full
size) of h with that sub-table's index bits removed. A flow therefore has a
different 64-bit identity in each sub-table, and two flows share an identity
only when their flow hashes are equal.

Flow table
----------

The table has four sub-tables of 1,024 sets by 4 ways (16,384 entries). An
item reads one set in each sub-table. An entry holds valid, kind (proxied or
learned), phase (OPENING, OPEN or CLOSING), a FIN flag per direction, the
fingerprint, a 32-bit value (the cookie while OPENING, the offset afterwards,
zero for a learned flow) and a 32-bit millisecond expiry. PASSTHRU means a
learned entry in phase OPEN.

An entry is live while it is valid and its expiry is after the item's own
millisecond time: ``expiry - now``, as a signed 32-bit difference, is
positive. A flow matches in a sub-table when a live way of its set holds its
fingerprint. No flow is ever held in two ways, so at most one way matches in
the whole table.

An insert (valid cookie, learning or software) first reuses a way of the
same flow that is valid but expired, with a release record (cause reuse) and
then an insert record. Otherwise it takes a way in the candidate set with the
most available ways (invalid or expired), ties going to the lowest sub-table,
and in that set the lowest invalid way, or else the lowest expired way, which
gets a release record first (cause replacement). When all four candidate
sets hold only live entries the insert is refused. A header is then dropped
with reason table full (a learning header is passed with reason learn
refused), the refusal is counted, and an overflow record with the tuple is
written unless one was already written in the same millisecond. A refused
software insert is counted and recorded in the same way.

A write sets the expiry to now plus the timeout of the new phase whenever the
phase changes: ``HANDSHAKE_MS`` for OPENING, ``IDLE_MS`` for OPEN and
PASSTHRU, ``CLOSE_MS`` for CLOSING. A header that refreshes (see the state
table) writes the expiry now plus the timeout of the entry's phase, but only
when less than seven eighths of that timeout remains (``expiry - now`` below
``T - T/8``, with ``T/8`` rounded down). Timeouts are below 2^31 ms.

State table
-----------

The header's column is its flow's live entry, or no live entry. The cells
give the action, the reason (in brackets) and the table change. "As its
kind" means FORWARD for a proxied entry and PASS for a learned one, both with
reason tracked.

Inbound rows:

.. list-table::
   :header-rows: 1

   * - Row
     - No live entry
     - OPENING
     - OPEN
     - PASSTHRU
     - CLOSING
   * - SYN
     - protect: SYNACK [cookie sent]; otherwise PASS [untracked]
     - protect: SYNACK [SYN on opening]; otherwise PASS [untracked]; no
       write
     - FORWARD [SYN on tracked], no write
     - PASS [SYN on tracked], no write
     - protect: SYNACK [SYN on closing]; otherwise as its kind [SYN on
       tracked]; no write
   * - ACK-bearing
     - protect: valid cookie inserts OPENING, OPEN [cookie valid]; refused
       DROP [table full]; failing PASS [grace pass] while the grace period
       runs, otherwise DROP [bad cookie]. Bypass, learn: PASS [untracked]
     - protect and valid cookie: OPEN [open again]; a cookie that differs
       from the stored one replaces it with expiry now plus
       ``HANDSHAKE_MS``, and an equal one writes nothing. Otherwise DROP
       [opening]
     - FORWARD [tracked], FIN sets the inbound FIN flag, refresh
     - PASS [tracked], FIN handling and refresh as OPEN
     - protect and valid cookie: the way is reused (release cause reuse,
       insert OPENING), OPEN [reused]; otherwise as its kind with refresh
   * - RST
     - protect: DROP [no flow]; otherwise PASS [untracked]
     - DROP [client reset], release (client reset)
     - FORWARD [tracked], move to CLOSING
     - PASS [tracked], move to CLOSING
     - as its kind, refresh
   * - other
     - protect: DROP [invalid]; otherwise PASS [untracked]
     - DROP [opening]
     - FORWARD [tracked]
     - PASS [tracked]
     - as its kind, refresh

Outbound rows:

.. list-table::
   :header-rows: 1

   * - Row
     - No live entry
     - OPENING
     - OPEN
     - PASSTHRU
     - CLOSING
   * - SYN-ACK
     - PASS [untracked]
     - ESTABLISH [established], offset = sequence number minus the cookie,
       move to OPEN
     - ESTABLISH [establish again] with the stored offset
     - PASS [tracked]
     - as its kind, refresh
   * - RST
     - PASS [untracked]
     - RESET [server reset] with value cookie plus one, release (server
       reset)
     - FORWARD [tracked], move to CLOSING
     - PASS [tracked], move to CLOSING
     - as its kind, refresh
   * - other
     - learning and ACK-bearing: insert PASSTHRU, PASS [learned]; refused
       PASS [learn refused]; otherwise PASS [untracked]
     - DROP [opening]
     - FORWARD [tracked], FIN sets the outbound FIN flag, refresh
     - PASS [tracked], FIN handling and refresh as OPEN
     - as its kind, refresh

FIN handling: a FIN flag set on a header of the OPEN or PASSTHRU cells that
name it (inbound ACK-bearing and outbound other) sets the entry's FIN flag of
the header's direction, which is a write. The expiry then changes only by the
refresh rule. When both flags are then set the entry moves to CLOSING with
expiry now plus ``CLOSE_MS``. "Move to CLOSING" sets the phase and the expiry now plus
``CLOSE_MS`` and leaves the FIN flags as they are.

A CLOSING entry whose two FIN flags are not both set was reached by an RST.
Such an entry handles every header other than an RST and an inbound SYN
exactly as the OPEN (proxied) or PASSTHRU (learned) column does, and the
write returns it to phase OPEN with expiry now plus ``IDLE_MS``, so a spoofed
RST cannot end a live flow. A valid cookie in protect mode still reuses the
way first. An RST or an inbound SYN on such an entry is handled by the
CLOSING column. A SYN never writes the table.

Verdict values
--------------

.. list-table::
   :header-rows: 1

   * - Action
     - Value
     - MSS, window scale, SACK fields
   * - PASS, DROP
     - 0
     - 0
   * - SYNACK
     - The cookie
     - The service's MSS and window scale, the client's SACK permitted bit
   * - OPEN
     - The cookie
     - The MSS table entry of the cookie's index, the cookie's window scale
       and SACK bit
   * - ESTABLISH, FORWARD
     - The entry's offset (new or stored)
     - 0
   * - RESET
     - The stored cookie plus one
     - 0

Pipeline
--------

An item accepted or injected in cycle t is at stage Sk in cycle t + k.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Accept a header or inject an op, sample the millisecond time, slot
       number, bank and grace flag (``shm_syn_age``)
   * - S1
     - Port class, service match in both directions, row, cookie fields and
       MSS compares (``shm_syn_class``)
   * - S2
     - Tuple, MSS index and the message words of both hashes
   * - S3 to S18
     - SipRounds, round r in stage S(r+2); flow hash at S17, MAC at S19
       (``shm_syn_sip``). The tuple is written into the side buffer at S3,
       which returns it at S21 for the records.
   * - S17
     - Read issue on the four sub-tables
   * - S18, S19
     - Rows with forwarding, fingerprint and expiry per way, candidate
       figures, MAC compare
   * - S20
     - Commit: exact state, decision (``shm_syn_decide``), row update,
       insert choice, records
   * - S21
     - Table writes, records into the event FIFO, verdict formation
   * - S22, S23
     - Verdict registers, then the verdict FIFO or the port

The verdict of a header accepted in cycle t is valid in cycle t + 23 when
``i_m_axis_verdict_tready`` is high, for every header.

Maintenance
-----------

Initialization writes every set of the four sub-tables with empty rows, one
set of every sub-table per cycle (1,024 cycles at the full size), before the
input opens. Initialization item i is injected in cycle i after reset (cycle
0 is the first cycle with ``i_rst_n`` high) and writes set i. Initialization
is done from cycle N + 21, where N is the number of sets, when the last
initialization write has reached the table at S21. ``o_s_axis_desc_tready``
can rise from then on, and scan ops and software ops wait for it.

In a cycle without an accepted header the first of these that applies is
injected at S0:

#. Before initialization is done, the next initialization item.
#. A pending software op, if the event room rule allows 2 records.
#. A due scan op, at least 4 cycles after the previous scan op, if the event
   room rule allows 4 records. Otherwise the op stays due.

The event room rule admits an item with a worst case of w records in cycle c
when the event FIFO count at the start of cycle c, plus the worst cases of
all items accepted or injected in cycles c - 21 to c - 1, plus w, is at most
64. The worst cases are 2 for a header or a software op, 4 for a scan op and
0 for an initialization item. Unlike the other blocks' scan ops, a proxy scan
op has no part that runs without records, so a due op waits for room instead.
Scan ops fall due once per ``SCAN_INTERVAL`` cycles (4 to 2,048) of the
active bank, on the timer and saturating due counter of the other blocks
(15), and ``CNT_SCAN_WAIT`` counts the cycles in which an op is due and none
is injected.

A scan op visits one set of one sub-table and releases every valid entry
that is expired at its own millisecond time, with a release record each
(cause idle expiry for OPEN and PASSTHRU, handshake expiry for OPENING,
closed for CLOSING). Scan op p of a pass visits sub-table p / N, set p mod
N, so a pass is 4,096 scan ops at the full size, sub-table by sub-table,
and the next pass starts again at sub-table 0, set 0.

An entry expires in the first cycle in which it is valid and not live at the
millisecond clock. It is released in the cycle in which the scan op that
removes it writes the table at S21. Every expired entry is released at most
one pass (4N x ``SCAN_INTERVAL`` cycles) plus 35 cycles after it expires,
provided that from its expiry until its release:

* no run of consecutive cycles in which a header is accepted or a software
  op is injected is longer than 15 cycles or longer than
  ``SCAN_INTERVAL`` - 4 cycles, and
* the event FIFO holds at most 18 records whenever a scan op is due, so the
  room rule admits it with every stage full of headers.

The 35 cycles are the 21 cycles from S0 to the write at S21 and up to 15
cycles in which a due scan op waits for a free cycle, less one cycle because
the previous visit to the set comes before the expiry. When a commit changes
the scan interval while an entry waits, the bound uses the largest interval
in force from the cycle before the expiry until the release. Outside the
premise scan ops wait and are never lost, and the bound holds only when free
cycles and room come.

A clear (``CTRL.clear``) requests one clear pass. The clear pass is the next
pass whose first scan op (sub-table 0, set 0) is injected in a cycle after
the request, and every scan op of that pass releases every valid entry it
visits, expired or not, with cause clear. A request during a clear pass
requests a further pass. ``STATUS.clear`` is set from the request until the
last scan op of the clear pass has been injected. The table is empty 21
cycles later, unless headers or software ops inserted entries into sets that
the pass had already visited.

Software ops go through the indirect registers and free pipeline slots, one
outstanding, and are hashed by the same engine: insert by tuple (proxied OPEN
with an offset, or learned PASSTHRU; a live entry of the same flow is
rewritten in place from the command, with both FIN flags clear, expiry now
plus ``IDLE_MS`` and no record, and otherwise the insert rules above apply
with cause software), delete (release cause software, or not found), and read
(phase, kind, FIN flags, value, expiry, sub-table, set and way, or not found).
Delete and read find only a live entry of the flow, and an expired one is left
for the scanner.

Flood scenario
--------------

The flood scenario (``flood_trace`` in the test suite) is a load test at the
full size, with 1 ms of bus time per cycle, run on one seed in every test
run. The flood trace and the capacity trace that the proxy's figures are
measured on, on three seeds each, are defined with their scoring in the
verification document (Target traces). The flood scenario gives one trace of
at least 200,000 headers. Eight
connections of a service in bypass mode are established and transferring
when a commit puts the service into protect mode with a grace period of
3,000 ms. From 100 cycles after that commit, spoofed headers take every
cycle in which no legitimate header waits for the input: 150,000 SYNs and
30,000 ACK-bearing headers with random sequence and acknowledgement numbers,
in random order, each from a random IPv4 source address and port to one of
50 servers of the service. 1,000 legitimate connections start at even
intervals over the trace. Each carries 200 to 3,000 bytes to its server and
500 to 6,000 bytes back and closes with FIN from both ends.

The scenario passes when every legitimate connection opens and carries all
its data with correct sequence and acknowledgement numbers at both endpoint
models, the eight established connections are learned in the grace period
and complete, no spoofed SYN and no failing ACK writes the table, and at most
one random ACK is admitted.

Configuration
-------------

Software writes shadow registers and commits them. The block keeps two
active banks. Every item samples the active bank at S0 and sees only that
bank's settings, so every header sees all old or all new settings. A commit
waits until no item of the older bank is between S1 and S21, the stage of
its records. The SipHash key has its
own commit, which is accepted only while every enabled service is in bypass
mode and the table holds no valid entry, and is refused with a sticky status
bit otherwise. So that no insert can still be in flight, it is also refused
while a configuration commit is pending, a software op is busy or an item of
the older bank is in flight.

To change the key: put every service in bypass mode and commit, request a
clear, wait until ``OCCUPANCY`` reads zero, write and commit the key, and
then put the services back in their modes. To remove a service: put it in
bypass mode, wait until its flows have ended or the idle timeout has passed,
then disable it. A service disabled at once leaves its proxied flows
untranslated, so they break.

Reset
-----

The block has one clock domain and one reset. While ``i_rst_n`` is low every
control register takes its reset value, the stream inputs are not ready, no
output stream is valid and the register slave accepts nothing. After reset
the initialization sweep runs and the input opens when it ends.

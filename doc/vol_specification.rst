Volumetric meter specification
==============================

Design
------

The volumetric meter counts the traffic of every prefix in a count-min sketch
for each window, lists a prefix whose count in a window reaches a threshold,
and polices every listed prefix with a token bucket of its own. Software can
list prefixes too, with a profile of their choosing, and can read the
policer entries and the sketch estimate of any key. The meter takes the scan
detector's descriptor and returns a verdict per header in the same format,
so it can stand in the same place in the pipeline, alone or beside the scan
detector.

Like the scan detector, the meter is a single pipeline in one clock domain.
In every cycle at most one item enters it: a header from the parser, an
initialization write, a scan op or a software op. Every item passes the same
stages, reads the policer table at S3 and the sketch at S4 to S6, and every
change of either table is decided at S8 and written at S9. Forwarding gives
each item the writes of every older item, so the meter behaves exactly as a
sequential machine that processes items one at a time in the order they
entered.

Headers always take the head of the pipeline. Maintenance items take only
cycles in which no header is accepted, so traffic is never stalled for them.
The descriptor input is closed only during initialization and after the
verdict stream has been backpressured (see the interface document,
Descriptor flow control).

Sizes below are those of the full configuration.

.. list-table::
   :header-rows: 1

   * - Item
     - Full
     - Layout
     - Formal
   * - Sketch rows
     - 4
     - 4
     - 4
   * - Counters per row (N)
     - 4,096
     - 1,024
     - 4
   * - Count width (C)
     - 32
     - 32
     - 16
   * - Policer sets of 4 ways
     - 256
     - 64
     - 1
   * - Profiles (P)
     - 8
     - 8
     - 2

Pipeline
--------

An item accepted or injected in cycle t is in stage Sk in cycle t + k.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Accept a header or inject a maintenance item. The item takes its
       context: millisecond time, monotonic nanosecond time, epoch stamp,
       configuration bank, window salt select, policer salt generation,
       sketch sweep position and pass age flags, and for headers a sequence
       number.
   * - S1
     - Key, increment and frame length (``shm_vol_key``). A software op takes
       the key captured at its ``OP_CMD`` write.
   * - S2
     - Row indexes and policer set (``shm_vol_hash``). Scan and
       initialization items take their index and set from their own
       pointers.
   * - S3
     - Policer read issue
   * - S4
     - Policer row with forwarding, early lookup that decides whether the
       sketch is read, sketch live-copy lookup for items that may read the
       sketch
   * - S5
     - Sketch copy select registered
   * - S6
     - Sketch macro read, only for items that read the sketch. Bucket cost
       of every profile (``shm_vol_cost``)
   * - S7
     - Sketch counters with forwarding from items two to five ahead,
       threshold less increment, bucket fit and limit of every profile
   * - S8
     - Last-hop forwarding of both tables from the item one ahead, exact
       policer state, sketch update and threshold test, every policer
       decision, records
   * - S9
     - Table writes, records into the event FIFO, software op result,
       estimate
   * - S10
     - Verdict encode
   * - S11
     - Verdict to the port or into the verdict FIFO

The verdict latency is 11 cycles for every header. Data registers of a stage
load only when the stage holds a valid item.

Keys
----

A header's key is 72 bits: a tag byte in bits 71:64 and up to 64 prefix bits
in bits 63:0. The address is the source or the destination address of the
descriptor, chosen by the key direction of the item's bank. The family is
the header's own IPv4 flag, so both families are metered at once, each with
its own prefix length L.

.. list-table::
   :header-rows: 1

   * - Family
     - Prefix bits 63:0
     - Tag bits 71:64
   * - IPv4
     - a[31:0] with its lowest 32 - L bits cleared, in bits 31:0, and zero
       in bits 63:32
     - {1'b0, direction, L - 1}
   * - IPv6
     - a[127:64] with its lowest 64 - L bits cleared
     - {1'b1, direction, L - 1}

The tag carries
the family, the direction and the prefix length, so a key made under one key
mode never equals a key made under another, and two IPv6 prefixes that differ
anywhere in their first 64 bits never share a key.

The increment of a header is 1 when the metric is packets and its frame
length when the metric is bytes. A frame length of zero is legal.

The four row indexes and the policer set are salted remainders of the key,
as given in the Volumetric meter hashes document. The window salt of an item
is the one of its own epoch (see Time base and windows). The policer salt is
the one in force in cycle t + 2 for an item accepted in cycle t.

Sketch
------

The sketch has four rows of N counters, each row its own one-read one-write
memory indexed by its own hash. A counter holds a 7-bit epoch stamp and a
C-bit count. A counter reads as zero for an item when its stamp differs from
the low 7 bits of the item's epoch or when its index is overdue (see
Scanning). Otherwise it reads as its count.

A header that is not listed at S8 (see Policer) is counted. In each row its
counter becomes the count read plus the increment, saturating at 2^C - 1, and
is written with the item's stamp. The header's estimate is the least of its
four updated counters. Its estimate reaches the threshold of its bank exactly
when every updated counter is at least the threshold. The sketch uses plain
count-min, not conservative update.

A header that is listed at S8 writes no counter. A header found listed by the
early lookup at S4 does not read the sketch, except while a software policer
insert or delete is anywhere between S0 and S9, because such an op can change
the entry's expiry before the header reaches S8. The early lookup can miss an
entry stored by an item up to four cycles ahead, and such a header then reads
the sketch and writes nothing.

Forwarding gives every item the counters written by each older item. At S7
the counters read from a row are replaced by the youngest write to the same
index by the items two to five ahead. At S8 the write of the item one ahead
replaces them when the index matches. The stamp and overdue checks apply to
forwarded counters as to RAM counters.

Each row sits behind ``shm_ram_1r1w`` with the read ordering of the scan
detector's sketch (see the scan detector's specification, Tables). Its two
copies use ``fakeram7_2048x39`` macros, and its live-copy table of N bits is
one ``fakeregfile_64x64`` at the full size and flops at the smaller sizes.
Only items that may read the sketch look up the live copy at S4: headers,
scan ops and ``OP_CMS_READ``. The copy is read at S6 only for items that read
the sketch. A header looks up before it is known whether the early lookup
finds it listed, so a listed header looks up its live copy and skips the
copy read. No other item reads a sketch memory. Rows are written only at S9,
by the headers above and by the scan and initialization items (see Scanning
and Initialization).

Policer
-------

The policer table has 256 sets of four ways. An entry holds a valid bit, a
static flag, the 72-bit key, a 3-bit profile, a 32-bit expiry in
milliseconds and the bucket state. Each set also holds the stamp of the
window of its last overflow record. An entry is live for an item when it is
valid and either static or the signed 32-bit difference of its expiry and the
item's millisecond time is positive. A header is listed when its set holds a
live entry with its key. Inserts, deletes, reads and releases match the key
alone.

Every policer change is decided at S8 and written at S9. Each item carries
its policer row from S4 to S8, and every decision at S8 updates the carried
row of every younger item with the same set, so every item sees the exact
sequential state at S8. The early lookup at S4 only decides whether the
sketch is read. Both lookups use the item's own millisecond time.

Buckets
~~~~~~~

The bucket is GCRA in its token-bucket form. Its state is a theoretical
arrival time (TAT) of 72 bits on the monotonic nanosecond clock, with 8
fractional bits, so it never wraps. ``now`` below is the item's monotonic
time from S0 in the same units (the nanosecond value times 256).

For a profile with mantissa M, exponent E and tolerance tau (in nanoseconds),
and a header of frame length n bytes:

* cost = floor(n x M x 2^E / 256), in 1/256 ns,
* the cost fits when cost is at most tau x 256,
* limit = now + tau x 256 - cost.

A header conforms when the cost fits and max(TAT, now) is at most the
limit, which is max(TAT, now) + cost at most now + tau. A conforming header
sets TAT to max(TAT, now) + cost. An exceeding header leaves TAT unchanged. A
frame whose cost exceeds the tolerance never conforms, so software sets the
tolerance to at least the cost of one largest frame. A new entry starts with
TAT equal to the inserting item's now.

The figures of every profile are computed for every header ahead of S8
(``shm_vol_cost``), so S8 only selects the entry's profile, compares and adds.
The cost is formed at S6 from the frame length and the rates of the header's
bank, and the fit and the limit at S7 from the cost, now and the tolerances.
Only these figures are registered between the stages.

Headers at S8
~~~~~~~~~~~~~

A listed header is checked against its entry's profile in the header's own
bank. When it conforms its TAT is updated and its verdict is conforming
(pass). When it exceeds, its verdict is exceeding with the profile's action,
and it writes no bucket state. An exceeding header refreshes a non-static
entry when less than half the hold time remains, that is when twice the
expiry minus the millisecond time is below the hold time of the header's
bank. The refresh sets the expiry to the millisecond time plus the hold time.

A header that is not listed is counted in the sketch (see Sketch). When its
estimate reaches the threshold, it inserts its key with the detected-prefix
profile of its bank, an expiry of its millisecond time plus the hold time and
the static flag clear. The insert takes, in this order:

#. a way that holds the same key, valid and not live, which is reused in
   place with a release record (cause 1) followed by the insert record,
#. the lowest way that is not valid,
#. the lowest way that is valid, not static and not live, with a release
   record (cause 2) for the old entry first,

and otherwise it is refused. An item whose policer salt generation is older
than the current one is refused whatever the row holds, with an overflow
record (cause 1). A refusal because the set is full writes an overflow record
(cause 0) only when the set's overflow stamp is not already the item's epoch
stamp, and sets the stamp. ``CNT_REFUSE`` counts every refused header
insert, for either cause, and every software insert refused because the set
is full. The
inserting header is checked against its new entry like a listed header, and
its verdict is detected. A refused header passes with verdict refused. Every
later header of a refused prefix whose estimate reaches the threshold tries
again, so the first one after a way frees is inserted.

No key is ever held in two ways of a set, and ``POL_OCCUPANCY`` counts valid
entries.

Time base and windows
---------------------

The millisecond clock, its step rule and the window epoch are the scan
detector's (see the scan detector's specification, Time base and windows),
with a window of 1 to 1,000 ms and a 16-bit epoch whose low 7 bits are the
stamp. A commit that changes the key direction, a prefix length or the
metric applies at the next millisecond tick and ends the window there.

The monotonic nanosecond clock starts at 0 after reset. In each cycle the
bus value T is compared with the previous cycle's bus value. When the signed
64-bit difference d is negative or above 1,000,000 the bus has stepped, and
the clock advances by 3 (one clock period, rounded down). Otherwise it
advances by d. It does not advance in the first cycle after reset. An item's
``now`` is the clock's value in its S0 cycle, before that cycle's advance.
The clock therefore follows the bus within the step limit and never goes
backwards, and a bucket is never starved or flooded by a step of the bus.

The meter holds two window salts and a select, staged and applied at the
window end as in the scan detector.

Maintenance and slot arbitration
--------------------------------

In a cycle without an accepted header the first of these that applies is
injected:

#. Before initialization is done, the next initialization write.
#. A pending software op, if the event room rule allows 2 records.
#. A due scan op, at least 4 cycles after the previous scan op. It has its
   policer part if the event room rule allows 4 records, and visits the
   sketch alone otherwise.

The event room rule, the scan timer, the due counter that saturates at 15 and
``CNT_SCAN_WAIT`` are the scan detector's (see the Shamisen-SCD
specification, Maintenance and slot arbitration), with worst cases of 2
records for a header or a software op, 4 for a scan op with its policer part
and 0 otherwise. Both blocks build them from the same module,
``shm_scan_sched`` (see the Shamisen-SCD specification, Shared modules).

Initialization
--------------

Initialization item i is injected in cycle i after reset (cycle 0 is the
first cycle with ``i_rst_n`` high), for i below N. It writes counter i of
every row with stamp 0 and count 0 and, for i below the number of policer
sets, an empty policer row i. Initialization is done from cycle N + 11, and
``o_s_axis_desc_tready`` can rise from then on. Nothing depends on RAM
contents before initialization is done.

Scanning
--------

A scan op visits the sketch index at the sweep pointer in all four rows and,
when it has its policer part, the policer set at the policer pointer, and
advances the pointers it used. A sketch pass takes N scan ops and a policer
pass 256.

At its policer set a scan op releases every valid, non-static entry that is
not live at its own millisecond time, each with a release record (cause 0),
in way order, and clears the set's overflow stamp when it is at least 64
windows old. At its sketch index it retires, in every row, a counter whose
count is not zero and whose index is overdue or whose age (the item's epoch
stamp minus the counter's stamp, modulo 128) is at least 64, by writing
count 0 with the item's stamp. A scan op writes a row only when it changes
it.

The overdue rule is the scan detector's with 7-bit stamps, and the pointers
and pass ages are kept by the same module, ``shm_sweep`` (see the
Shamisen-SCD specification, Shared modules). The meter keeps two pass ages, the number of window ends since the current sketch pass began
and since the previous pass began, each saturating at 127. Every item
samples the sweep pointer and the flags "current age at least 64" and
"previous age at least 64". An index below the sampled pointer is overdue
when the first flag is set, and any other index when the second flag is
set. Every counter that survives a visit is younger than 64 windows, so an
index that is not overdue cannot hold an aliased stamp. ``STICKY[1]`` is set
in every cycle in which the second flag is set, or the first flag is set with
the pointer above zero.

The policer needs no overdue rule, because its TAT cannot wrap and an
entry's liveness is decided by its expiry. Policing therefore stays exact
when no free cycle comes for any length of time.

Release bound
~~~~~~~~~~~~~

An expired auto entry is released at most one policer pass of scan ops (256
x ``SCAN_INTERVAL`` cycles) plus 23 cycles after it expires, under the
premise of the scan detector's release bound: no run of consecutive cycles in
which a header is accepted or a software op is injected longer than 15
cycles or longer than ``SCAN_INTERVAL`` - 4 cycles, and every scan op has its
policer part. Outside the premise scan ops wait and are never lost.

Configuration and commit
------------------------

Software writes the shadow registers and then ``CTRL[0]``. The commit copies
the shadow registers at its write and is pending from the next cycle. It
applies at the end of the first cycle in which no item of the inactive bank
is in S1 to S11 and, when it changes the key direction, a prefix length or
the metric, in which the millisecond clock ticks. The staged settings are
then written into the inactive bank and the active bank flips, so items
accepted from the next cycle carry the new bank.

The window length and scan interval of the active bank are used by the time
base and the scanner from the cycle after the flip. The key mode and metric
are used at S1, the profiles' rates at S6, their tolerances and the threshold
at S7, the hold time and detected-prefix profile at S8 and the profiles'
actions at S10, each from the item's own bank. An entry keeps its profile
number, so a commit that changes a profile's rate applies to every entry of
that profile from the first header of the new bank.

The policer salt can be written only while the policer holds no valid entry
and no S8 decision of the same cycle stores one. Each accepted write
advances a 4-bit generation, and every item carries the generation of its
acceptance cycle.

The key tag carries direction and prefix length, so after a key-mode commit
no header matches an entry made under the old mode. Auto entries of the old
mode expire and are released, and static entries stay until software deletes
them.

Software table access
---------------------

Software writes ``OP_KEY0`` to ``OP_KEY2`` and ``OP_ARG`` as needed and then
the command into ``OP_CMD``, which captures the operands. One op is
outstanding at a time. The key is the 72-bit key as reported in event
records. An op is hashed like a header with the salts of its own acceptance,
takes one free pipeline slot, and acts exactly between the header accepted
before it and the header accepted after it.

.. list-table::
   :header-rows: 1

   * - Op
     - Effect
   * - Policer insert
     - A live entry of the key is rewritten in place with the command's
       profile, static flag and expiry, and keeps its TAT. Result updated,
       no record. Otherwise the key is inserted as under Headers at S8 with
       the command's profile and static flag, an expiry of the item's
       millisecond time plus the hold time, TAT equal to now, and insert
       cause 1. Result done, full (no record, counted in ``CNT_REFUSE``) or
       stale (no record).
   * - Policer delete
     - A valid entry of the key, live or not, is removed with a release
       record (cause 3). Result done or not found.
   * - Policer read
     - Returns the way, valid and static flags, profile, expiry and TAT of a
       valid entry of the key, live or not. Result done or not found.
   * - Sketch read
     - Returns the four counters of the key as an item at that slot reads
       them, and their least value. Result done.

The hold time is ``OP_ARG``, or ``HOLD_MS`` of the op's bank when
``OP_ARG`` is zero. A static entry keeps the expiry field it was written
with and never expires.

When an op completes, all result registers are replaced. A policer op
reports its policer set. An insert that is done or updated reports the way,
flags, profile, expiry and TAT of the entry as stored. A delete or read
reports those of the entry it found. A sketch read reports the four counters
and the estimate, and its policer fields read as zero. Every other field
reads as zero, and so do all of them before the first op completes.

Events
------

An item produces at most four records at S8, which enter the event FIFO at
S9 as the interface document describes. A header or software op produces at
most two (a release and an insert, or one overflow) and a scan op at most
four. While the collector keeps up, every insert is followed by exactly one
release record for the same entry, by expiry, reuse, replacement or delete.
``CNT_INSERT`` and ``CNT_RELEASE`` count records as they are produced,
before any loss.

Verdicts
--------

The verdict is formed at S10 from the outcome at S8, as listed in the reason
table of the interface document. ``CNT_CONFORM`` and ``CNT_EXCEED`` count
verdicts as they are formed.
The verdict FIFO, the hold flag and the descriptor credit are those of the
scan detector, built from the same module, ``shm_verdict_out`` (see the
Shamisen-SCD specification, Shared modules).

Accuracy traces
---------------

Detection accuracy is measured on the meter's accuracy trace, defined here
before any measurement. One trace is drawn for each of the seeds 1 to 5 and
scored on its own.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Headers
     - 200,000 in 250,000 cycles, IPv4, key by source /32, metric packets.
       Every fifth cycle carries no header and the bus advances 40 ns per
       cycle, so four headers take 200 ns of bus time.
   * - Windows
     - 1 ms each, so the trace spans 10 windows of 20,000 headers and 5,000
       free cycles
   * - Threshold
     - 50 packets per window
   * - Hold time
     - 2 ms
   * - Scan interval
     - 8 cycles, so a policer pass takes 2,048 cycles
   * - Heavy prefixes
     - 20, two of which start in each window. From its first window on, a
       heavy prefix sends in every window a count drawn uniformly from 2 to
       10 times the threshold.
   * - Light prefixes near half the threshold
     - 100, each sending in every window a count drawn uniformly from 20 to
       24
   * - Light prefixes
     - drawn in each window from a pool of 25,000 other prefixes, each with
       a count from a Pareto distribution (shape 1.2, minimum 1, rounded
       down, at most 24), until light headers fill the rest of the window
   * - Order
     - every header of a window is placed at a uniformly random position of
       that window, and the free cycles stay in place
   * - Sketch
     - full size, salts 0, no software op, no backpressure

An entry is live from its insert to the end of the next window. Its
remaining time is then at least 1 ms, which is half the hold time, so it is
never refreshed. It expires at the start of the second window after its
insert. The scanner then releases it within one policer pass, unless the
prefix reaches the threshold first and reuses the entry in place. A heavy
prefix is therefore inserted in its first window and again in every second
window after it, so some heavy prefix must be detected afresh in each
window.

A prefix must be listed in every window in which its true count reaches the
threshold, no later than the header at which its true count reaches it. A
prefix whose entry from an earlier window is still live counts as listed.
At most 0.1% of the prefixes whose true count stays below half the
threshold in every window may ever be listed. Both are scored against exact
counts of the trace, on every seed and in every window, and the fraction of
nonzero counters of each row is reported for every window (at least half is
required).

Policing accuracy is measured on a trace in which one prefix, already
listed with a profile of 1 Gb/s and a tolerance of one 1,500-byte frame
(12 us), sends 1,500-byte frames at 2 and at 10 times the rate for 100 ms of
bus time. Over every interval of the run the bytes passed must be at most
the rate times the interval plus the tolerance's worth of bytes, and over
the whole run at least 99% of the rate times 100 ms. The RTL must match the
model bit for bit on that trace.

Reset
-----

The meter has one clock domain and one reset. While ``i_rst_n`` is low every
ready and valid output is low. At the first cycle with ``i_rst_n`` high all
control state, counters and registers hold their reset values, both FIFOs are
empty, items in flight are gone (their verdicts and records are never sent),
the millisecond clock, the monotonic clock and the epoch are zero, the
active bank is 0 with reset settings in both banks, and initialization starts
again. AXI4-Lite is usable in that first cycle. Descriptors are taken once
initialization is done.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Register write out of range, to a read-only or unmapped address, or
       with a partial ``wstrb``
     - SLVERR, nothing changes
   * - Read of an unmapped address
     - SLVERR with zero data
   * - ``OP_CMD`` while busy, or with a refused code or profile
     - SLVERR
   * - ``CTRL[0]`` while a commit is pending
     - SLVERR
   * - Policer salt write with a valid entry in the table
     - SLVERR
   * - Insert into a set with no free or expired way
     - Refused, counted, overflow record at most once per set and window
   * - Insert by an item of an older policer salt generation
     - Refused, overflow record (cause 1)
   * - Event FIFO full
     - Records dropped, counted, ``STICKY[0]`` set
   * - Time base stepped backwards or more than 1 ms forwards
     - Re-anchored, counted, ``STICKY[2]`` set; the monotonic clock
       advances by one clock period
   * - Scan ops starved for 64 windows
     - Overdue sketch indexes read as zero and are retired at their next
       visit, ``STICKY[1]`` set; policing is unaffected
   * - Verdict stream backpressured
     - Input closed until the verdict FIFO has drained

Shamisen-SCD specification
==========================

Design
------

Shamisen-SCD is a single pipeline in one clock domain. In every cycle at most
one item enters it. An item is a header from the parser, an initialization
write, a scan op or a software table op. Every item passes the same stages,
reads the blacklist and the sketch at fixed stages and writes them at one
later stage (S9), so the block behaves as a sequential machine that processes
items one at a time in the order they entered. Forwarding inside the pipeline
gives each item the writes of every older item, whether or not they have
reached the RAMs.

Headers always take the head of the pipeline. Maintenance items take only
cycles in which no header is accepted, so traffic is never stalled for them.
The descriptor input is closed only during initialization after reset and
after the verdict stream has been backpressured (see the interface document,
Descriptor flow control).

The ports, the bit layouts of descriptors, verdicts and records, and the
register map are given in the interface document. Sizes below are those of
the full configuration. The formal configuration has 4 sketch sets, 1
blacklist set and 16-bit bitmaps, and the layout configuration has 2,048
sketch sets and 256 blacklist sets.

Pipeline
--------

An item accepted or injected in cycle t is in stage Sk in cycle t + k.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Accept a header or inject a maintenance item. The item takes its
       context: millisecond time, epoch, configuration bank, window salt
       select, blacklist salt generation, sketch sweep position and pass age
       flags, and for headers a sequence number.
   * - S1
     - Key and counted field (shm_key). A software op takes the key captured
       at its ``OP_CMD`` write.
   * - S2
     - Hashes (shm_hash). Scan and initialization items take their sets from
       their own pointers instead.
   * - S3
     - Blacklist read issue
   * - S4
     - Blacklist row with forwarding, early lookup that decides whether the
       sketch is read. Sketch live-copy lookup for every header,
       sketch software op and sketch scan op, before that decision is known.
   * - S5
     - Sketch copy select registered
   * - S6
     - Sketch macro read, only for items that read the sketch
   * - S7
     - Sketch row with forwarding from items two to five ahead, ones-count of
       each way
   * - S8
     - Last-hop forwarding of both tables from the item one ahead, exact
       blacklist state, sketch match and update, every table decision, records
   * - S9
     - Table writes, records into the event FIFO, software op result
   * - S10
     - Verdict encode
   * - S11
     - Verdict to the port or into the verdict FIFO

The verdict latency is 11 cycles for every header. Data registers of a stage
load only when the stage holds a valid item.

Tables
------

The sketch has 8,192 sets of two ways. A way (slot) holds a valid bit, a
reported flag, a 2-bit activity, a newest flag, an 8-bit epoch stamp, a 32-bit
fingerprint and a 128-bit bitmap. Each sketch set also holds a claim, a valid
bit and a 4-bit tag (see Sketch). The blacklist has 1,024 sets of four ways,
each holding a valid bit, a 64-bit key and a 32-bit expiry in milliseconds.
Row layouts are the packed structs ``sk_set_t`` (the claim above the two ways
of ``sk_row_t``) and ``bl_row_t`` of ``shm_pkg``. Rows are read and written
whole.

Both tables sit behind ``shm_ram_1r1w``, which builds a one-read one-write
memory from two single-port copies and a live-copy table. A read in cycle c
of the blacklist returns data in cycle c + 1 and reflects every write issued
up to cycle c - 1. A sketch read looked up in cycle c is read from its copy
in cycle c + 2 and returns data in cycle c + 3. It reflects every write
issued up to cycle c - 1, may or may not reflect writes issued in cycles c
and c + 1, and never reflects a write issued in cycle c + 2 or later. The
forwarding of both tables is built against these two statements. RAM contents
are undefined after power-up and after reset.

Keys and hashes
---------------

The canonical key is 64 bits and is chosen per header by its IPv4 flag, so
both families are tracked at once. The counted field is the destination
address, the destination port, or both. The key modes, the fold of IPv6
addresses, the four salted remainders and their constants are given in the
Hashes document. In port and pair modes a header whose protocol is not TCP
(6), UDP (17), SCTP (132) or UDP-Lite (136) is not counted. It still gets the
blacklist check.

Every header also has an other key, the key its source would have under the
other prefix mode of its family: the /24 key in /32 mode and the /32 key in
/24 mode, the /128 fold in /64 mode and the /64 key in fold mode. The other
key is hashed to a blacklist set with the same blacklist salt. It only looks
up the blacklist, so a source listed before a key-mode change stays listed
under its old key until that entry expires.

The window salt of an item is the one of its own epoch (see Time base and
windows). The blacklist salt is the one in force in cycle t + 2 for an item
accepted in cycle t.

Sketch
------

A slot is fresh when it is valid, its stamp equals the low 8 bits of the
item's epoch and its set is not overdue (see Scanning). Its age is the item's
epoch minus its stamp, modulo 256. A slot is held when it is fresh, or when it
is valid with the reported flag set, its set is not overdue and its age is
below 128. A header hits when a held slot holds its fingerprint, so a reported
slot is hit whatever its stamp until the scanner retires it. At most one way
can hit. A slot that is not held reads as empty, with a ones-count of zero.

A counted header that misses is admitted when its admission bits (see the
Hashes document) are zero. The admission bits combine the low bits of the
header's bitmap bit with the fingerprint of its salted key, so each source is
admitted on its own one destination in eight. Every aligned block of 16
consecutive addresses or ports holds exactly two admitted destinations of a
source, so a sweep of consecutive destinations is admitted within its first
31, whatever its alignment. A counted header that misses is also admitted when it matches the claim of its set, which it does when the
claim is valid and its tag equals the low 4 bits of the header's fingerprint.
A header that matches the claim and whose admission bits are not zero is
admitted only by the claim.

A header that is not blacklisted at S8 is handled as follows. Only the first
case applies to a header that is not counted, which otherwise passes and
writes nothing, so a refused source is blocked on every protocol.

* Hit, reported flag set. The bitmap is left alone. The header gets the block
  action and retries the blacklist insert quietly (see Blacklist). If the
  insert succeeds the slot is freed. Otherwise the slot is restamped with the
  item's epoch when its stamp differs, and nothing is written when it does
  not.
* Hit, reported flag clear. The header's bit is set. The new ones-count is
  the old count plus one if the bit was clear. The header crosses when the
  new count is at least the threshold of its bank. A header whose bit was
  already set and that does not cross writes nothing. A header that sets a
  new bit also raises the activity of the slot by one, to at most 3.
* Miss, admitted. When a way is not held, the header takes the lowest such
  way. When both ways are held and reported it writes nothing and is
  untracked, so two refused sources in one set do not evict each other.
  Otherwise it chooses a candidate way, as follows. A held way is established
  when its reported flag is set or its ones-count is at least a third of the
  threshold of the header's bank, rounded down, and active when its activity
  is above 0. When one way is reported, or exactly one way is established, the
  candidate is the other way. Otherwise it is the way with the lower activity.
  When neither way is established and both activities are 0, the candidate is
  way 1 if the newest flag of way 0 is set and way 0 if not. At any other
  equal activity it is the way with the lower ones-count (way 0 on a tie). A
  header that is admitted only by the claim, and whose candidate is active
  while the other way is established, writes nothing and is untracked. Any
  other header whose candidate is active is refused. A refused header lowers
  the activity of the candidate to 0 when the candidate is not established and
  the other way is, and by one otherwise. It leaves the other way alone, writes
  the claim as valid with the low 4 bits of its fingerprint as the tag, writes
  the row and is untracked. Otherwise the header replaces the candidate. A
  header that takes a free way lowers the activity of the other way to 1 when
  it is above 1, whether or not that way is held, and a header that replaces a
  way lowers the activity of the other way by one when it is above 0. Either
  header clears the other way's newest flag and the claim, and writes a slot
  with its stamp, fingerprint, a bitmap holding only its bit, the reported flag
  clear and the newest flag set. The activity of the new slot is 1 when the
  header took a free way beside a held way whose activity is then 1, and 0
  otherwise. The new count is 1 and the header crosses if the threshold is 1.
* Miss, not admitted. The header writes nothing and is untracked.

The restamp of a reported slot, the freeing of a slot by a successful retry
and the write of a crossing are the only writes by a header whose bit is
already set. Such a header can cross after a commit lowers the threshold or a
software sketch insert writes the bitmap. There is at most one restamp per
reported source and window.

Activity tells a source that is still counting from one that has stopped. A
replacement lowers the activity of the way it keeps by one, so a holder keeps
its way while it sets new bits faster than admitted misses arrive in its set.
A take of a free way leaves the other way at an activity of at most 1, and a
new slot beside an active holder starts at 1, so the two are level and the
next admitted miss of the set is refused rather than replacing either of them,
unless it is admitted only by the claim beside an established way, when it
waits. At that equal activity the new slot, with fewer ones, is the candidate,
so a refused source that holds the claim replaces it at its next header unless
the new slot has set a bit in between.
The newest flag marks the way of the set's last allocation by a header.
Between two ways that are not established and both at an activity of 0, the
older one is the candidate, so a new slot at 0 is not replaced by the next
admitted miss before its holder has had a chance to count, unless the older
way is more active or established. Between two equally active ways otherwise, the one
further from the threshold is the candidate.

An admitted miss whose candidate is active is refused, so two sources
counting towards the threshold in one set keep both ways. A candidate that is
not established beside an established way spends all of its activity on one
refusal. Any other candidate spends one step per refusal, so a holder that has
stopped refuses as many admitted misses as its activity and is then replaced,
while a holder that sets a new bit between two admitted misses of its set
keeps its way. An established way is never the candidate beside a way that is
not, so an established source that has stopped keeps its way for the rest of
the window, and the admitted misses of the set take turns in the other way.

The claim lets a refused source try again at its next header instead of at its
next admitted destination, which can be dozens of headers later because
admission is a fixed function of the destination. While the claim holds the
refused source's tag, every miss of the refused source is admitted. Beside a
way that is not established it is refused again and spends one more step,
until the candidate's activity is 0 and the source replaces it. Beside an
established way the refusal has already taken a candidate that is not
established to 0, so the next miss replaces it, and a candidate that has set a
new bit since then, or that is established, is not spent by the claim. A
candidate that sets new bits faster than the claim spends it keeps its way.
Every allocation by a header clears the claim, and initialization clears it
with the row. Hits, software sketch ops and the scanner leave it alone. The
claim has no stamp, so it can outlast the window in which it was written.
Sources of one set whose fingerprints share the low 4 bits share its claim, so
a refusal can admit the next miss of another such source. Activity, the newest
flag and the claim take part in no other decision, and a hit never reads them.

Admission delays the start of counting, so software converts a threshold of
D distinct destinations into a ones-count threshold for 128-bit bitmaps as
T = max(1, floor(128 x (1 - (127/128)^(D - 7)) + 0.5)), where 7 is the mean
number of destinations a source sends before its first admitted one by its
admission bits. A claim can admit a source earlier, so such a source can
cross earlier than the formula suggests. A
source with D distinct destinations, each sent once, reaches a ones-count of
about T. Admission is a fixed function of the salted key and the counted
field, so a destination refused once is refused on every revisit while the
source is untracked and does not match the claim of its set. Once admitted, a
source is counted in full, revisits of earlier refused destinations included,
so a source that revisits destinations can cross earlier than the formula
suggests.

A reported slot keeps blocking its source across windows while the source
keeps sending, because each window's first hit restamps it. A source that
stops sending leaves its slot unrestamped, and the scanner retires it when
its age reaches 128. A window-salt change, and a commit that changes the key
mode, give every source a new set and fingerprint, so a source with a
reported slot no longer hits it. The source passes and is counted afresh,
subject to admission, until it crosses again, and the orphaned slot is
retired by the scanner. A reported slot is not freed by a software blacklist
insert or delete of its key, so software that lists or unlists a refused
source should also delete its sketch slot, or the slot can list the source
again on old evidence.

A crossing header makes exactly one blacklist insert. If the insert succeeds
it frees its slot (valid cleared), because the source skips the sketch while
it is listed. If the insert is refused it writes its updated slot with the
reported flag set, so the source does not retry on every header and flood the
event stream. Later headers that hit the reported slot get the block action
and retry quietly (no overflow record). The flag is cleared when the slot is
written again by an allocation.

Forwarding gives every item the row written by each older item. At S7 the row
from the RAM is replaced by the youngest matching written row of the items
two to five ahead, and the ones-count of each way is computed from
the result. At S8 the row of the item one ahead replaces it when the sets
match, and its counts come with it, so S8 holds only the increment and the
threshold compare. The freshness check applies to forwarded rows as to RAM
rows.

Blacklist
---------

An entry is live for an item when it is valid and the signed 32-bit
difference of its expiry and the item's millisecond time is positive. A
header is blacklisted when its set holds a live entry with its key, or the set
of its other key holds a live entry with the other key. A blacklisted header
gets the block action and neither reads nor writes the sketch. An expired
entry that has not been released yet blocks nothing. Inserts, deletes, reads
and releases use the key alone.

A header reads two blacklist rows at S3, one for each key. The second read
uses a second copy of the table that takes every write exactly as the first,
so both rows see the same forwarding described below.

Every blacklist change is decided at S8 and written at S9. Each item carries
its blacklist rows from S4 to S8, and each decision at S8 updates every
carried row of every younger item with the same set, so every item sees the
exact sequential state at S8. Its verdict, its sketch write and any insert it makes
use that state. A header behind a crossing header of the same source is
therefore blocked, although its own read ran before the insert existed.

The early lookup at S4 only decides whether the sketch is read. A header
found blacklisted there skips the sketch read, except while a software
blacklist delete is anywhere between S0 and S9, because the delete could
unlist the source before the header reaches S8. A header that the early lookup
misses costs one unneeded sketch read.

An insert by a header or by software uses the exact row at S8, in this order
of precedence.

#. An item whose blacklist salt generation is older than the current one is
   refused with an overflow record (cause 1).
#. A live entry of the same key already exists. Nothing is written (software
   result "exists").
#. An expired entry of the same key exists. It is refreshed in place with a
   release record (cause 1) followed by an insert record.
#. A way is not valid. The lowest such way takes the entry.
#. A way holds an expired entry. The lowest such way takes the entry, with a
   release record (cause 2) for the old entry first.
#. Otherwise the insert is refused with an overflow record (cause 0).

The new expiry is the item's millisecond time plus the block duration of its
bank (or ``OP_ARG`` for a software insert when it is not zero). A header that
crosses always gets the block action, whatever the insert's outcome. A
retried insert from a reported slot that is refused produces no record. No
key is ever stored twice in a set, and ``BL_OCCUPANCY`` counts valid entries.

Time base and windows
---------------------

The millisecond clock ``MS_NOW`` starts at 0 after reset. It is derived from
``i_time_ns`` without a divider. The block keeps the next millisecond
boundary and the bus value of the previous cycle. In every cycle, with T the
bus value:

* In the first cycle after reset the boundary is set to T + 1,000,000.
* Otherwise, if T minus the previous value (as a signed 64-bit difference) is
  negative or above 1,000,000, the bus has stepped. The boundary is set to
  T + 1,000,000, ``CNT_TIME_STEP`` counts the step, and the clock does not
  tick.
* Otherwise, if T minus the boundary (signed 64-bit) is zero or positive, the
  clock ticks. It advances by one at the end of the cycle and the boundary
  advances by 1,000,000.

The clock therefore advances by at most one per cycle and never decreases,
and a stepped bus neither stops windows nor expires entries early. The 64-bit
bus may wrap.

A window lasts ``WINDOW_MS`` ticks of the active bank. A window counter counts
ticks. In a cycle with a tick, the window ends when the counter plus one
reaches the window length or when a commit that changes the key mode or the
counted field applies in that cycle. At a window end the epoch advances by
one and the counter restarts at zero. Otherwise the counter advances. The
epoch advances only on a tick, so at most once per millisecond. Every item
carries the epoch of its acceptance cycle.

The block holds two window salts and a select. ``CTRL[1]`` stages the value
of ``WSALT_HI`` and ``WSALT_LO``. At the first window end after the staging
cycle, the staged salt is written into the unselected salt register and the
select flips at the end of that cycle. An item hashes with the salt its own
select names, because items accepted just before the window end reach the
hash stage after it.

Maintenance and slot arbitration
--------------------------------

Maintenance items are placed at S0 by shm_age, which takes the choice
between a software op and a scan op from the shared ``shm_scan_sched`` (see
Shared modules). In a cycle without an accepted header the first of these
that applies is injected:

#. Before initialization is done, the next initialization write.
#. A pending software op, if the event room rule allows 2 records.
#. A due scan op, at least 4 cycles after the previous scan op. It visits a
   blacklist set and a sketch set if the event room rule allows 4 records,
   and a sketch set alone otherwise.

The event room rule admits a maintenance item with a worst case of w records
in cycle c when the event FIFO count at the start of cycle c, plus the worst
cases of all items accepted or injected in cycles c - 9 to c - 1, plus w, is
at most 32. The worst cases are 2 for a header or a software op, 4 for a scan
op with a blacklist part, and 0 otherwise. Maintenance therefore never fills
more than half of the event FIFO, and records from later headers keep room.
A scan op that visits only a sketch set produces no record, so the sketch
sweep goes on while the collector stalls.

Scan ops fall due once per ``SCAN_INTERVAL`` cycles of the active bank. A
timer starts at zero in the cycle initialization completes. In each cycle in
which the timer plus one reaches the interval, one scan op falls due and the
timer restarts, and otherwise the timer advances. Due scan ops wait in a
counter that saturates at 15. ``CNT_SCAN_WAIT`` counts the cycles in which
the counter is not zero and no scan op is injected.

A software op becomes pending in the cycle after its ``OP_CMD`` write. It is
injected once, runs through the pipeline like any item, and its result is
visible in ``OP_STATUS`` from cycle t + 10 when it was injected in cycle t.

Initialization
--------------

After reset the block writes every sketch row and every blacklist row empty.
Initialization item i is injected in cycle i after reset (cycle 0 is the
first cycle with ``i_rst_n`` high). It writes sketch row i and, for i below
the number of blacklist sets, blacklist row i. Initialization is done from
cycle N + 11, where N is the number of sketch sets, when the last
initialization item has left the pipeline, and ``o_s_axis_desc_tready`` can
rise from then on. The live-copy
tables become defined by these writes. Nothing depends on RAM contents before
initialization is done.

Scanning
--------

A scan op visits the sketch set at the sweep pointer and, when it has a
blacklist part, the blacklist set at the blacklist pointer, and advances the
pointers it used. A blacklist pass takes 1,024 such ops and a sketch pass
8,192.

At its blacklist set a scan op releases every valid entry that is not live at
its own millisecond time, each with a release record (cause 0), in way order.
At its sketch set it clears both ways if the set is overdue. Otherwise it
clears every valid way whose age, the item's epoch minus the stamp modulo
256, is at least 128. A scan op writes a row only when it changes it.

The block keeps two pass ages (in the shared ``shm_sweep``), the number of
window ends since the current sketch pass began and since the previous pass
began, each saturating at 255.
Both start at zero when initialization is done. A pass ends with the scan op
that visits the last sketch set. At the end of that cycle the previous age
takes the current age (counting a window end in the same cycle) and the
current age restarts at zero. Every item samples the sweep pointer and the two
flags "current age at least 128" and "previous age at least 128". A set below
the sampled pointer is overdue when the first flag is set, and any other set
when the second flag is set. The scan op's own set equals its sampled pointer.
Every slot that survives a visit is younger than 128 windows, so a set that is
not overdue cannot hold an aliased slot, and stamp aliasing is impossible
rather than unlikely. ``STICKY[1]`` is set in every cycle in which the second
flag is set, or the first flag is set with the pointer above zero.

Release bound
~~~~~~~~~~~~~

An entry expires in the first cycle in which it is valid and not live at
``MS_NOW``. That is the cycle after the tick that reaches its expiry, or the
cycle after its write when a refresh or replacement stores it already
expired. It is released in the cycle in which the scan op that removes it
writes the blacklist at S9. The scan period is one blacklist pass of 1,024
scan ops at one per scan interval, 1,024 x ``SCAN_INTERVAL`` cycles.

Every expired entry is released at most one scan period plus 23 cycles after
it expires, provided that from its expiry until its release:

* no run of consecutive cycles in which a header is accepted or a software
  op is injected is longer than 15 cycles or longer than
  ``SCAN_INTERVAL`` - 4 cycles, and
* every scan op has its blacklist part.

The 23 cycles are the 9 cycles from S0 to the write at S9 and up to 15
cycles in which a due scan op waits for a free cycle, less one cycle because
the previous visit to the set comes before the expiry. A free cycle within
three cycles of the previous scan op cannot take a waiting op, because scan
ops are at least 4 cycles apart, so one free cycle per scan interval would
let the due ops fall behind without limit. At the 200GbE rate about one
cycle in nine is free, so an input that spreads its idle cycles evenly meets
the premise at scan intervals of 13 cycles and more. At the shortest
interval of 4 cycles the premise allows no header at all.

When a commit changes the scan interval while an entry waits, the bound uses
the largest scan interval in force from the cycle before the entry expires
until its release. The timer keeps its count across the commit, so after a
shorter interval is applied an op falls due at once when the timer has
already reached it.

Outside the premise, scan ops and software ops wait and are never lost, and
``CNT_SCAN_WAIT`` counts the cycles in which due scan ops waited. Release
within the scan period then holds only when free cycles come. This residual
is accepted and listed among the known issues.

Configuration and commit
------------------------

Software writes the shadow registers and then ``CTRL[0]``. The commit copies
the shadow registers at its write and is pending from the next cycle. It
applies at the end of the first cycle in which no item of the inactive bank
is in S1 to S11 and, when it changes the key mode or the counted field, in
which the millisecond clock ticks. The staged settings are then written into
the inactive bank and the active bank flips, so items accepted from the next
cycle carry the new bank. A commit that changes the key mode or the counted
field starts a new window at that tick. Items in flight keep their own bank,
so every header sees all old or all new settings.

The window length and the scan interval of the active bank are used by the
time base and the scanner from the cycle after the flip. The key mode and
counted field are used at S1, the threshold and block duration at S8 and the
action at S10, each from the item's own bank.

The blacklist salt can be written only while the blacklist holds no valid
entry and no S8 decision of the same cycle stores one. Each accepted write advances a 4-bit generation. Every item carries
the generation of its acceptance cycle, and an insert by an item of an older
generation is refused, because the entry would sit in a set where the new
salt never looks.

Software table access
---------------------

Software writes ``OP_KEY``, ``OP_ARG`` and ``OP_BITMAP`` as needed and then
the op code into ``OP_CMD``. The ``OP_CMD`` write captures the operands, so
software may rewrite the operand registers while the op is pending without
changing it. One op is outstanding at a time. The key is the canonical 64-bit
key (as reported in event records). Ops are hashed like headers with the
salts of their own acceptance.

.. list-table::
   :header-rows: 1

   * - Op
     - Effect
   * - Blacklist insert
     - As an insert under Blacklist, with the software insert cause. Result
       done, exists, full or stale.
   * - Blacklist delete
     - A valid entry of the key is removed with a release record (cause 3),
       expired or not. Result done or not found.
   * - Blacklist read
     - Returns the way and expiry of a valid entry of the key, expired or
       not. Result done or not found.
   * - Sketch insert
     - A hit overwrites the bitmap with ``OP_BITMAP``, writes the item's
       stamp and clears the reported flag, the activity and the newest flag.
       A miss takes the lowest way that is not held, or else the way with
       the lower ones-count (way 0 on a tie), without the admission rule or
       the activity, and writes a slot with the item's stamp, an activity of
       0 and the newest flag clear. It leaves the other way alone. Result
       done.
   * - Sketch delete
     - A hit is cleared. Result done or not found.
   * - Sketch read
     - A hit returns its way, ones-count, reported flag, stamp and bitmap.
       Result done or not found.

When an op completes, all result registers are replaced. Every op reports
its set (blacklist set for blacklist ops, sketch set for sketch ops). A
blacklist insert reports the way and expiry of the entry it stored (done) or
found (exists). A blacklist delete or read reports the way and expiry of the
entry it found. A sketch insert or delete reports the way it wrote or
cleared. A sketch read reports the way, ones-count, reported flag, stamp and
bitmap of the slot it found. Every other field reads as zero, and so do all
of them before the first op completes.

Events
------

An item produces at most four records at S8, which enter the event FIFO at
S9 as the interface document describes. A header produces at most two (a
release and an insert, or one overflow), a software op at most two and a scan
op at most four. While the collector keeps up, every insert is followed by
exactly one release record for the same entry, whether by expiry, refresh,
replacement or delete. ``CNT_INSERT``, ``CNT_RELEASE`` and ``CNT_OVERFLOW``
count records as they are produced, before any loss.

Verdicts
--------

The verdict is formed at S10 from the outcome at S8. A blacklisted header
gets reason 3. A header that is not counted gets reason 2 unless it hits a
reported slot. Otherwise the sketch outcome decides, as listed in the reason table of the interface
document. ``CNT_PASS`` to ``CNT_MIRROR`` count verdicts as they are formed.

Reset
-----

The block has one clock domain and one reset. While ``i_rst_n`` is low every
ready and valid output is low. At the first cycle with ``i_rst_n`` high all
control state, counters and registers hold their reset values, both FIFOs are
empty, items in flight are gone (their verdicts and records are never sent),
the millisecond clock and epoch are zero, the active bank is 0 with reset
settings in both banks, and initialization starts again. AXI4-Lite is usable
in that first cycle. Descriptors are taken once initialization is done.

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
   * - ``OP_CMD`` while busy, or with code 0 or 7
     - SLVERR
   * - ``CTRL[0]`` while a commit is pending
     - SLVERR
   * - Blacklist salt write with a valid entry in the table
     - SLVERR
   * - Insert into a set with four live entries
     - Overflow record (cause 0), or none for a retry from a reported
       slot. The header still gets the block action.
   * - Insert by an item of an older blacklist salt generation
     - Overflow record (cause 1), or none for a retry from a reported
       slot. The header still gets the block action.
   * - Event FIFO full
     - Records dropped, counted, ``STICKY[0]`` set
   * - Time base stepped backwards or more than 1 ms forwards
     - Re-anchored, counted, ``STICKY[2]`` set
   * - Scan ops starved for 128 windows
     - Overdue sets read as empty and are cleared at their next visit,
       ``STICKY[1]`` set
   * - Verdict stream backpressured
     - Input closed until the verdict FIFO has drained

Shared modules
--------------

The modules below know nothing of the scan detector's tables or registers and
import no block package. The volumetric meter instantiates the same files with
its own parameters, and neither block copies the other's logic. The scan
detector's values are given below and the meter's differ only where noted.

.. list-table::
   :header-rows: 1

   * - Module
     - Parameters (scan detector values)
     - Function
   * - ``shm_fifo``
     - ``DEPTH`` (16), ``WIDTH`` (16)
     - Synchronous FIFO, used for verdicts
   * - ``shm_ram_1r1w``
     - ``DEPTH``, ``WIDTH``, ``LIVE_IN_FLOPS`` (sketch 8,192 x 351 with a
       register-file live table, blacklist 1,024 x 388 with live bits in flops)
     - One-read one-write table built from two single-port copies and a
       live-copy table, with the read ordering given under Tables
   * - ``shm_ram_1rw``
     - ``DEPTH``, ``WIDTH``
     - Single-port RAM on ``fakeram7_2048x39`` from 2,048 rows up and on
       ``fakeram7_256x256`` below, flops up to 4,096 bits
   * - ``shm_rf_1r1w``
     - ``DEPTH``, ``WIDTH``
     - Register file with a bit mask, in flops below 4,096 bits, on
       ``fakeregfile_64x64`` from 4,096 bits up to 64 rows and on
       ``fakeregfile_128x64`` above 64 rows
   * - ``shm_remainder``
     - ``IN_W`` (64, 128 or 144), ``REM_W`` (32), ``POLY``
     - Remainder of v(x)·x^REM_W modulo x^REM_W + ``POLY`` as one XOR
       network, one instance per remainder
   * - ``shm_time_base``
     - ``TIME_W`` (64), ``MS_W`` (32), ``WINDOW_W`` (16), ``EPOCH_W`` (16),
       ``NS_PER_MS`` (1,000,000), ``STEP_LIMIT_NS`` (1,000,000)
     - Millisecond clock, tick, step detection, window counter, window end
       and epoch, as in Time base and windows
   * - ``shm_axil_slave``
     - ``ADDR_W`` (12), ``DATA_W`` (32)
     - AXI4-Lite handshakes and responses
   * - ``shm_bank_commit``
     - ``WIDTH`` (configuration bank, or 64 for the window salt), ``RESET``
     - Staged copy, pending flag, bank select and two banks. A stage request
       loads the staged copy and sets the pending flag. When the flag is set
       and the block's apply condition holds, the bank that is not selected
       takes the staged copy and the select flips at the end of the cycle.
       The configuration bank commit and the window-salt stage are one
       instance each.
   * - ``shm_evt``
     - ``WIDTH`` (128), ``DEPTH`` (64), ``LANES`` (4), ``USE_RAM`` (0)
     - Event FIFO that takes up to ``LANES`` records a cycle in four
       interleaved banks, with the loss count and flow rules of the interface
       document (Event flow control). With ``USE_RAM`` the banks are
       ``shm_rf_1r1w`` instances, and the port behaves the same.
   * - ``shm_scan_sched``
     - ``INTERVAL_W`` (12), ``PENDING_MAX`` (15), ``GAP`` (4), ``COUNT_W``
       (7), ``STAGES`` (9), ``RECS`` (4), ``HDR_RECS`` (2), ``SW_RECS`` (2),
       ``ROOM_LIMIT`` (32), ``SCAN_ROOM`` (0)
     - Scan timer, due counter, scan spacing, event room rule and the choice
       of a software op or a scan op for a free cycle, as in Maintenance and
       slot arbitration. With ``SCAN_ROOM`` every scan op is long, and a due
       op waits until the room rule allows ``RECS`` records.
   * - ``shm_sweep``
     - ``SETS`` (8,192, meter N), ``TABLE_SETS`` (1,024, meter 256),
       ``AGE_W`` (8, meter 7), ``AGE_LIMIT`` (128, meter 64), ``AGE_MAX``
       (255, meter 127)
     - Sweep pointer, second-table pointer, pass ages and the overdue flags,
       as in Scanning
   * - ``shm_verdict_out``
     - ``DEPTH`` (16), ``WIDTH`` (16), ``INFLIGHT_W`` (4)
     - Verdict FIFO, hold flag and descriptor credit, with the rules of the
       interface document (Descriptor flow control)

``shm_axil_slave`` takes writes and reads with the timing of the interface
document (Register timing) and knows no register. In the cycle of a taken
write it presents the address, data and strobes to the block's register
decode, which returns the write's error flag in the same cycle. In the cycle
of a taken read it presents the address, and the decode returns the read data
and error flag in the same cycle. A read with its error flag set is answered
with SLVERR and zero data, and a write with its error flag set with SLVERR.

``shm_scan_sched`` is told whether initialization is done, whether a header
is accepted in the cycle and whether a software op is pending, and it reads
the scan interval and the event FIFO count. It returns the software op or
scan op to inject in the cycle, whether that scan op is long (it has its
second-table part and may produce ``RECS`` records), and the wait flag that
``CNT_SCAN_WAIT`` counts. An initialization write is placed by the block
itself, because no software op or scan op is injected before
initialization is done. ``shm_sweep`` advances the sweep pointer on every
scan op and the second-table pointer (blacklist, or the meter's policer) on
every long scan op.

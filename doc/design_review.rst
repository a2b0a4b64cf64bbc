Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported faults that they could
show. A second reading of the plan against the requirements added the cases
marked R. The table gives each failing case, its severity, the fix taken (or
the reason for none) and the test or run that covers it. Scenario names refer
to the test plan in the verification document.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A new window salt takes effect at a window end while items of the old
       window are still before the hash stage. They hash with the new salt,
       miss their slots and do not cross where a sequential machine would.
     - serious
     - Two window salts are held. Each item takes the select of its own
       epoch at S0 and hashes with that salt.
     - ``wsalt_boundary``
   * - DR-02
     - An empty blacklist gets a new salt while a crossing header hashed under
       the old salt is in flight. Its entry lands in the old set, later
       headers look in the new set and pass, and a later insert stores the
       key twice.
     - serious
     - Every item carries the blacklist salt generation. An insert by an
       older generation is refused with an overflow record.
     - ``bsalt_race``
   * - DR-03
     - Two scanners and a benign source share a set. The first scanner is
       listed but its slot keeps a way, so the second scanner and the benign
       source take turns in the other way and the second scanner never
       crosses.
     - serious
     - A crossing header whose insert succeeds frees its slot. A refused
       insert sets the reported flag instead.
     - ``two_scanners``
   * - DR-04
     - At 85% load, with every miss allocating, sources sharing a set take
       turns in the weaker way and every turn is a write (about 0.27 writes
       per benign header against 0.15).
     - serious
     - A miss into a set with two fresh ways replaces the weaker way only
       when three further bits of the bit hash are zero.
     - ``make accuracy``, ``accuracy_1``
   * - DR-05
     - Headers arrive every cycle for 256 windows, no scan op runs, and a slot
       written 256 windows earlier matches its stamp again.
     - serious
     - Maintenance still takes free cycles only. A set whose last visit may
       be 128 or more windows old is overdue, reads as empty and is cleared at
       its next visit. Waiting scan ops are counted. The residual, that
       releases and software ops wait for free cycles, is accepted and
       listed among the known issues.
     - ``starve_formal`` (formal size)
   * - DR-06
     - Rapid commits of the counted field, or a forward time step with 1 ms
       windows, advance the epoch many times while the sweep visits almost
       nothing, and a slot aliases.
     - serious
     - The epoch advances only on a millisecond tick. Mode-changing commits
       apply at the next tick. The clock advances at most one per cycle.
     - ``commit_atomic``, ``rapid_field_commits``
   * - DR-07
     - The time base steps back 10 s. Holding the millisecond clock would stop
       windows and expiry.
     - serious
     - A step beyond 1 ms either way re-anchors the nanosecond reference and
       is counted.
     - ``time_wrap``
   * - DR-08
     - 4,096 entries expire together at a scan interval of 1. Release records
       arrive faster than one per cycle and the event FIFO overflows while
       the collector takes every beat.
     - serious
     - Scan ops are at least four cycles apart, and an op is injected only
       when the event FIFO has room for its worst case.
     - ``expire_4096``, ``maint_room``
   * - DR-09
     - A 128-bit popcount inside the S8 loop stage nearly fills the cycle.
     - serious
     - Ones-counts are computed at S7 and carried with forwarded rows. S8
       adds one bit and compares.
     - ``make synth``
   * - DR-10
     - After a verdict stall the input resumes with verdicts queued, and every
       later verdict leaves late.
     - minor
     - After a stall the input stays closed until the verdict FIFO is empty.
     - ``verdict_backpressure``
   * - DR-11
     - If the S4 and S8 expiry checks used the live clock, a tick between them
       would leave a header without the sketch row it needs.
     - minor
     - Both checks use the item's own millisecond time.
     - ``expiry_edge`` and the blacklist unit testbench
   * - R1
     - A sweep of 128 consecutive destinations changes only seven address
       bits. With a free rotation those bits can land where the bit hash never
       sees them, so the scan sets one bit and is never detected.
     - serious
     - The rotations are limited to a table of rotations for which the low
       address and port bits map with full rank onto the bit index and the
       admission bits. The table generator checks every entry with galois.
     - The hash table generator, ``sequential_sweep``
   * - R2
     - A stalled collector leaves no event room, so no scan op is injected,
       the sketch pointer stops, every set becomes overdue after 128 windows
       and no scanner can cross.
     - serious
     - Separate sketch and blacklist pointers. A scan op without event room
       still visits its sketch set, which produces no record.
     - ``collector_stall_sweep`` (formal size)
   * - R3
     - After one refused insert the reported flag lets a scanner pass for the
       rest of a long window, even when a way frees up.
     - serious
     - A header that hits a reported slot gets the block action and retries
       the insert. A refused retry sends no record.
     - ``full_set``, ``reported_retry``
   * - R4
     - A key-mode change makes the next lookup use another key, so a source
       listed under its /32 key passes under its /24 key although its entry
       has time left.
     - serious
     - Every header also looks up its other key, the key under the other
       prefix mode of its family, in a second copy of the blacklist that
       takes every write. Inserts use the current key only.
     - ``mode_change_listed``
   * - R5
     - Scan releases fill the event FIFO up to the room rule, and a header
       accepted right after an op finds no room for its insert record.
     - serious
     - Maintenance items may only fill the event FIFO to 32 of its 64
       entries, counting the worst case of items in flight.
     - ``maint_room``
   * - R6
     - A blacklist salt write is taken in the cycle in which the S8 decision
       of a crossing header stores the first entry. The insert was decided
       with the old generation, so the entry sits in a set that the new salt
       never looks at.
     - serious
     - The write is also refused in a cycle in which an S8 decision stores
       an entry.
     - ``bsalt_store``

Admission change
----------------

The sketch-writes target was missed with admission limited to full sets,
because almost every source took a slot on its first miss and then wrote
once for every new destination. The change subjects every counted miss to
admission. It was reviewed in two rounds by reviewers who had no part in it.
The first round read the requirements, the change and the specification and
recomputed the figures with a sequential model of the Sketch section. The
second worked cases through the revised Sketch section and the Hashes
document. Rows AR-05 to AR-11 come from the second round, and the
specification carries every fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR-00
     - Almost every source takes a slot on its first miss, and a tracked
       source writes once per new destination. The accuracy trace gives
       0.225 sketch writes per benign header against a target of 0.15.
     - serious
     - Every counted miss is admitted one time in eight, whether or not a
       way is free. A miss that is not admitted writes nothing.
     - ``make accuracy``, ``sweep_admission``, ``port_admission``
   * - AR-01
     - A rate field of up to one in 16 needs four admission bits, and the
       rank rule for sweeps then holds for only 1 of 144 rotations of the
       bit polynomial, so no rotation table can be built.
     - serious
     - The rate is fixed at one in eight. No register field is added.
     - The hash table generator
   * - AR-02
     - Admission taken from the bit hash alone depends only on the counted
       field and the window salt. In port mode every source's port-443
       headers are admitted or refused together.
     - serious
     - The admission bits combine bit-hash bits with fingerprint bits, so
       each source is admitted on its own destinations.
     - ``port_admission``, the hash table generator
   * - AR-03
     - A scanner is refused by a full blacklist set and its slot is
       reported. At the window end the slot reads as empty, so the scanner
       passes until it crosses again, in every window while the set stays
       full.
     - serious
     - A valid reported slot with a matching fingerprint is a hit whatever
       its stamp, until its set is overdue or its age reaches 128. The hit
       restamps it, blocks and retries the insert quietly.
     - ``refused_across_windows``, ``reported_slot_retired``
   * - AR-04
     - The threshold conversion under admission is exact only for sources
       that send once to each destination.
     - minor
     - The specification gives the conversion and states that a revisiting
       source is counted in full once admitted.
     - ``sweep_admission``, ``accuracy_1``, ``make accuracy``
   * - AR-05
     - With admission from bit-hash bits 9 to 7, some permitted rotations
       make those bits depend on the address bits above bit 6. A sweep of
       128 consecutive addresses that is not aligned (10.0.0.192 to
       10.0.1.63 from 192.0.2.1 with rotation entry 1) admits none of them,
       so about 7% of sequential sweeps at that salt are never counted.
     - serious
     - The admission bits take bit-hash bits 2 to 0, onto which the low four
       address and port bits map with full rank under every permitted
       rotation. Every aligned block of 16 consecutive destinations holds
       two admitted ones, so a sweep is admitted within its first 31. The
       generator checks the rank with galois.
     - ``sweep_unaligned``, the hash table generator
   * - AR-06
     - In port mode a refused scanner sends ICMP. The header is not counted,
       skips the sketch and passes, although every header of the source
       must get the block action from the crossing verdict on.
     - minor
     - Headers that are not counted also read the sketch, and a reported
       hit blocks them like a counted header.
     - ``refused_other_protocol``
   * - AR-07
     - A refused source is unblocked by a window-salt change or a key-mode
       commit, because its key then maps to another set and fingerprint.
     - minor
     - None. The reported slot holds no key, so it cannot be found under the
       new salt. The specification states the case and the README lists it
       among the known issues.
     - Not tested
   * - AR-08
     - Software lists a refused source and later deletes it. The reported
       slot has aged while the source skipped the sketch, and its next
       header lists the source again on old evidence.
     - minor
     - The specification tells software to delete the sketch slot of a
       source that it lists or unlists.
     - Not tested
   * - AR-09
     - Two refused scanners share a sketch set. An admitted miss of a third
       source replaces the reported way with fewer ones, and the two
       scanners then evict each other.
     - minor
     - An admitted miss prefers a held way whose reported flag is clear, and
       is untracked when both ways are held and reported.
     - ``two_reported_one_set``
   * - AR-10
     - A reported hit whose bit is already set restamps the slot, a write
       against the rule that such a header writes nothing.
     - minor
     - The specification states the exception, at most one restamp per
       reported source and window.
     - ``refused_across_windows``
   * - AR-11
     - The Hashes document's examples still applied the old admission rule.
     - minor
     - The examples were recomputed under the new rule.
     - The model's hash self-check

Replacement rule
----------------

The replacement rule of the Sketch section decides which source keeps a way
of a full set. Every version of the rule was reviewed by a reviewer who had
no part in it, who read the requirements, the plan and the specification,
worked cases through it and replayed a sequential model of the Sketch
section on the accuracy trace and its stress, late and late stress variants.
The table keeps the failing cases of those reviews, each with the part of
the present rule that fixes it, or None. RR-09 to RR-13 come from the review
of the rule before the newest flag, on seeds 1 to 1,000 of every variant and
on cases worked by hand, and RR-14 to RR-16 from the review of the rule
before the claim, on seeds 1 to 2,000 of every variant with a sequential
model written from the specification alone, and from the scenario work. Both
models agree with ``dv/model`` on every scanner and write of seeds 1 to 20 of
every variant.

RR-17 to RR-24 come from the review of the claim rule, which differs from the
rule before the claim in four ways. A take lowers the activity of the other
way by one instead of clearing it. Every admitted miss whose candidate is
active is refused, and every refusal lowers the candidate's activity by one.
A refusal also writes a claim, a valid bit and the low 4 bits of the refused
header's fingerprint, and a later miss of the set with that tag is admitted
until the next allocation by a header clears the claim. The claim rule was
chosen on seeds 1 to 2,000, so the review replayed it and the rule before the
claim with a sequential model on seeds 2,001 to 4,000 of every variant, none
of which took part in the choice, and worked one-set sequences through both
rules. On 14 of those traces under the claim rule and 11 under the rule
before the claim, the sequential model gives the same figures as
``dv/model`` with the same rule: every missed scanner with its own-slot
figures, the benign and extra sources blocked, the occupancy and the writes
per benign header to 12 digits. Every case of the S8 decision is defined under
the claim rule, for software sketch ops, scan ops, initialization, crossings,
reported retries and claim matches alike.

The present rule differs from the claim rule in four ways. A take of a free
way lowers the activity of the other way to 1 when it is above 1 (the take's
cap), and the new slot starts at an activity of 1 beside a held way that is
then active (the level start). A refusal by a candidate that is not
established beside an established way takes its activity to 0, and any other
refusal lowers it by one. A header admitted only by the claim whose candidate
is active beside an established way writes nothing and is untracked (the
claim wait). The present rule was chosen from about 65 rules on seeds 1 to
4,000 of every variant and checked on seeds 4,001 to 4,500, which were
generated for that check. RR-25 to RR-29 come from its review, which replayed
the present rule and both earlier rules with a sequential model on every trace
of seeds 4,501 to 6,000 of every variant, none of which took part in the
choice, and worked one-set sequences and cases built by hand through all
three. The sequential model gives the same scanners blocked and writes as
the earlier runs of each rule on 120 traces, and the same figures as
``dv/model`` to 12 digits on stress seeds 4,521 and 5,012 and late stress
seeds 4,553 and 5,681. The review also read the miss path of ``dv/model``
against the Sketch section and found every case of the S8 decision defined.
Neither of the last two reviews ran RTL, a testbench, synthesis or layout.
``make accuracy`` runs ``dv/model`` with the present rule on every seed that
misses by replacement under the present rule or the rule before the claim on
seeds 2,001 to 6,000, and its figures are those of the verification
document.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR-00
     - A set holds a benign source with 15 ones and a scanner with 7. Every
       admitted miss of a passing source replaces the way with fewer ones, so
       the scanner restarts from one bit each time and ends below the
       threshold. Stress seeds 11 and 12 block 49 of 50 scanners. A limit
       of 4 ones below which any admitted miss replaces a way leaves the same
       fault for a young scanner slot (stress seed 58).
     - serious
     - The candidate of an admitted miss is the less active way, and a
       replacement lowers the activity of the way it keeps by one, so a
       source that is still counting keeps its way.
     - ``make accuracy`` (stress seeds 11, 12 and 58),
       ``weaker_way_scanner``, ``accuracy_stress_11``
   * - RR-01
     - A way that only a credit or a ones-count protects stays protected
       after its source stops. Two sources that count five destinations
       early in a window and stop then hold their set for the rest of it,
       and a scanner of that set that starts later is never tracked.
     - serious
     - A candidate at an activity of 0 is replaced by the next admitted
       miss, and every refusal spends the candidate's activity, so a holder
       that has stopped refuses three admitted misses at most.
     - ``make accuracy`` (late and late stress variants),
       ``late_scanner_locked_set``
   * - RR-02
     - A scanner whose first 75 destinations are all refused by admission
       counts only its last 54 and reaches 45 ones against the threshold of
       46, whatever the replacement rule (seed 26 of every variant, and seed
       73 with its first 77 refused). The admission lead gives 7.4e-5 misses
       per scanner, 3.7e-3 of traces of 50 scanners.
     - serious
     - None. The rate of admission is what keeps the sketch writes within
       their target, and the threshold conversion follows the mean lead.
       The README lists the miss among the known issues.
     - ``make accuracy`` (seeds 26 and 73, missed, with the exact figure)
   * - RR-03
     - With a credit that every new bit of a holder restores, a scanner that
       starts late in a set whose holders set a bit now and then must spend
       their credit with several admitted destinations, and again after
       each of their new bits (late seeds 13, 25, 48, 103, 110, 157 and 198,
       late stress seeds 7, 25, 39, 48, 59, 76, 97, 147, 148, 161, 175, 179
       and 190).
     - serious
     - There is no credit. A holder that has stopped refuses at most as many
       admitted misses as its activity, and the claim lets a refused scanner
       try again at each of its headers instead of at its next admitted
       destination.
     - ``make accuracy`` (those seeds), ``accuracy_late_stress_7``,
       ``weaker_way_scanner``
   * - RR-04
     - A source that has stopped in an established way is never the
       candidate beside a way that is not established, so it keeps its way
       for the rest of the window.
     - minor
     - None. Such a source has counted a third of the way to the
       threshold. The Sketch section states the case.
     - Not tested
   * - RR-05
     - The verification document's count of sketch writes left out the
       write of a miss that changes only the replacement state.
     - minor
     - The Accuracy trace section counts a refused miss that lowers the
       activity as a write.
     - ``make accuracy``
   * - RR-06
     - A scanner replaces way 0 of a set whose ways both hold 1 one at an
       activity of 0. The next admitted miss, before the scanner's second
       header, finds the same tie and replaces way 0 again, so the scanner
       is next tracked at its 78th header and ends with 45 ones (stress
       seed 346).
     - serious
     - The newest flag. Between two ways at an activity of 0 that are not
       established, the older way is the candidate.
     - ``make accuracy`` (stress seed 346), ``accuracy_stress_346``
   * - RR-07
     - Below a third of the threshold two counting sources do not keep both
       ways. At equal activity the way with fewer ones is the candidate, and
       a source beside a more active one is the candidate whatever its
       ones-count (trace seed 131, crossing at the 91st header instead of
       the 59th, still blocked).
     - minor
     - An admitted miss whose candidate is active is refused, also beside a
       way that is not established, so two sources that both set new bits
       keep both ways.
     - ``weaker_way_limit``
   * - RR-08
     - A late scanner beside an established way and a holder whose activity
       is old is refused up to three times, each costing the gap to its next
       admitted destination (late seed 68, crossing at the 110th header
       instead of the 54th; on an independent late trace the scanner missed).
     - serious
     - A refusal by a candidate that is not established beside an
       established way takes all its activity, so such a holder refuses one
       admitted miss at most, and the claim lets the scanner replace it at
       its next header.
     - ``stale_activity_refusal``, ``make accuracy`` (late stress seeds 728
       and 942)
   * - RR-09
     - A new slot has an activity of 0 and 1 one, and the replacement that
       made it cleared the activity of the other way. The next admitted miss
       of the set, often a benign source that lost its way and revisits its
       admitted destination, replaces it before its holder sends another
       header, and does so again at each of the scanner's admitted
       destinations (an independent trace of about 27% occupancy, 49 of 50
       scanners blocked).
     - serious
     - A replacement lowers the activity of the way it keeps by one instead
       of clearing it, and the newest flag makes the older of two inactive
       ways that are not established the candidate.
     - ``new_slot_returning_source``, ``new_slot_earlier_holder``
   * - RR-10
     - A header that takes a free way leaves the other way's activity alone,
       and that activity may be old. A scanner that takes the free way beside
       a benign holder at an activity of 3 is less active than it at the
       next admitted miss and is replaced (stress seeds 416 and 949).
     - serious
     - The take's cap and the level start. A take lowers the activity of the
       other way to 1 and clears its newest flag, and the new slot starts at
       1 beside it, so the next admitted miss is refused instead of replacing
       the new slot (RR-27).
     - ``make accuracy`` (stress seeds 416 and 949),
       ``free_way_keeps_counting_scanner``
   * - RR-11
     - A refusal lowered the activity of both ways. Two established scanners
       in one set lose their activity to a burst of three refused misses,
       and the fourth replaces the one at 0 with 38 ones (trace and stress
       seed 426).
     - serious
     - A refusal lowers only the candidate's activity, by one when the
       candidate is established.
     - ``make accuracy`` (trace and stress seed 426)
   * - RR-12
     - With a refusal that clears an established candidate, two established
       scanners lose the less active one to two refused misses in a row
       (trace seed 12). With a new slot at an activity of 1, a new benign
       slot beside an established way refuses the scanner's next admitted
       miss (stress seed 409).
     - serious
     - An established candidate spends one step per refusal. A new slot
       starts at 1 only after a take beside an active holder, and when it
       refuses a scanner beside an established way it drops to 0, so the
       claim lets the scanner replace it at its next header.
     - Sequential model, seeds 1 to 1,000
   * - RR-13
     - With the newest flag deciding every tie between ways that are not
       established, the older of two equally active counting ways is
       replaced even when it has counted further: a scanner with 13 ones
       beside a scanner with 4, both at an activity of 3 (trace and stress
       seed 1736, stress seed 1376).
     - serious
     - The newest flag decides only between two ways at an activity of 0.
       At any other equal activity the way with fewer ones is the
       candidate.
     - Sequential model, seeds 1,001 to 2,000
   * - RR-14
     - A young scanner beside an established way is always the candidate,
       and it is refused out only while it is active. Benign sources that
       lost their way and revisit their admitted destinations replace it
       whenever it has set no new bit since the last admitted miss, and a
       young benign candidate that has just set a bit refuses the scanner's
       admitted misses (late stress seed 1230). In a set with a second
       scanner, the same returning sources replace the less active scanner
       below the established level or drain an established one one step per
       refusal (trace and stress seeds 1577 and 1656).
     - serious
     - The refusal of every admitted miss whose candidate is active, also
       beside a way that is not established, keeps the second scanner's way,
       and the claim lets a scanner refused by a young benign way replace it
       at its next header, so the scanners of these seeds are blocked. Beside
       an established way a young scanner can still lose its way to a
       refused source's next header (RR-25).
     - ``make accuracy`` (trace and stress seeds 1577 and 1656, late stress
       seed 1230)
   * - RR-15
     - The sentence of the Sketch section on the newest flag claimed that a
       new slot outlasts the next admitted miss whenever the other way is
       not established, which fails when the older way is more active.
     - minor
     - The sentence names the exception.
     - Reading
   * - RR-16
     - A replacement takes one step from the activity of the way it keeps,
       so a holder that stopped at an activity of 3 keeps 2 after a late
       scanner replaces the other way. The scanner's new slot is the
       candidate of the next admitted miss until it has set three new bits
       (``late_scanner_locked_set`` places its first passing miss after the
       scanner's fourth bit). On the sequential model no late or late stress
       trace of seeds 1 to 2,000 misses by it.
     - minor
     - None. The single step keeps the lead of a kept source that is still
       counting over the new slot (RR-09).
     - ``late_scanner_locked_set``
   * - RR-17
     - Two scanners count at the same time in a set whose other way holds an
       established source that has stopped. Every header of the refused
       scanner matches the claim and takes one step from the holder, which
       gains at most one step per header, so the two scanners swap the free
       way at their own header rate. Neither reaches the 15 ones at which the
       stopped way would become the candidate, and each swap restarts a
       bitmap at one bit. Over 2,000 one-set sequences of two scanners with
       128 random destinations each, interleaved at random beside a way of 20
       ones, 66 of the 4,000 scanners miss by replacement, against 7 under the
       rule before the claim.
     - serious
     - None (RR-26). Such a set is rare on the accuracy trace. Of the stress
       traces of seeds 2,001 to 3,000, 140 hold two scanners in one set, and
       in 4 of them that set also holds a source that reaches 15 ones with a
       slot of its own.
     - ``make accuracy`` (late stress seed 4,206, missed), one-set sequences,
       not in the project
   * - RR-18
     - A take lowers the activity of the other way by one instead of clearing
       it. A scanner that takes a free way beside a stopped holder with an
       old activity of 3 is then at 0 against 2, so it is the candidate of the
       next admitted miss and is replaced outright, because the newest flag
       breaks only a tie at 0. On late stress seed 2,979 a scanner takes the
       way at its 34th header, the admitted miss of a benign source replaces
       it 780 headers later, before its 35th, and its next admitted
       destination is its 75th, from which it sets 41 ones. The rule before
       the claim clears the holder's activity on the take (RR-10) and blocks
       the scanner.
     - serious
     - The take's cap and the level start. The holder drops to 1 and the new
       slot starts at 1, so the next admitted miss is refused instead of
       replacing the new slot, and the scanner of late stress seed 2,979 is
       blocked. The new slot is the candidate of that refusal and drops to 0,
       so the refused source can still replace it at its next header (RR-27).
     - Sequential model, late stress seed 2,979,
       ``free_way_keeps_counting_scanner``
   * - RR-19
     - Every admitted miss whose candidate is active is refused, also beside
       a way that is not established, and the destination of a refused
       header is not counted. On late stress seed 2,059 a scanner first
       admitted at its 70th header (47 ones with a slot of its own) is
       refused at its 70th and 71st headers by a young benign way at an
       activity of 2 beside a way of 12 ones, replaces it at its 72nd and ends
       with 45 ones. The rule before the claim does not refuse beside a way
       that is not established and blocks the scanner. It misses the same
       scanner on stress seed 2,059 by the case of RR-20.
     - serious
     - Partly. Beside an established way a refusal takes a candidate that is
       not established to 0, so the claim lets the refused scanner replace it
       at its next header. Beside a way that is not established each refusal
       still takes one step, and late stress seed 2,059 and stress seed 5,012
       miss by this case (RR-28).
     - ``make accuracy`` (late stress seed 2,059 and stress seed 5,012,
       missed), ``refusal_keeps_refused_scanner``
   * - RR-20
     - The case of RR-16 misses on fresh seeds. A holder that stopped at
       an activity of 3 keeps 2 after a replacement of the other way, so
       the new slot is the candidate of the next admitted miss. On late
       stress seed 2,814 a returning benign source replaces the
       scanner's new slot before the scanner's next header, under both
       rules (the slot is taken at its 22nd header with the claim, at
       its 20th without). Its next admitted destination is its 76th
       header, from which it sets 39 ones. On late stress seed 3,374 a
       scanner admitted at its first header is refused twice (RR-19),
       takes the way at its third and is replaced the same way before
       its fourth, and it sets 45 ones from its next admitted
       destination, its 71st. Under the rule before the claim trace seed
       2,363 and stress seed 2,059 miss by this case.
     - serious
     - Partly. Like the claim rule, the present rule refuses the returning
       sources while the new slot is active, and it blocks the scanners of
       trace seed 2,363, stress seed 2,059 and late stress seeds 2,814 and
       3,374. A new slot made by a replacement still starts at 0 beside a
       holder that keeps an activity of 1 or 2, and late stress seed 5,681
       misses by this case under all three rules.
     - ``make accuracy`` (trace seed 2,363, stress seed 2,059, late stress
       seeds 2,814 and 5,681, the last missed), ``late_scanner_locked_set``
   * - RR-21
     - Two established scanners share a set at 85% occupancy. The one with
       35 ones sets no new bit for about 9,000 headers, three refused misses
       of returning benign sources take its activity from 3 to 0 (the case of
       RR-11), and the next admitted miss replaces it. Its later slots are
       replaced at once or start too late (stress seed 2,930, 68 ones with a
       slot of its own, missed under both rules). With the claim, one of the
       three refused headers is refused by its own admission bits and is
       admitted only because its source shares the tag of the source that
       holds the claim.
     - serious
     - None. Activity saturates at 3, so a stopped established source
       outlasts three admitted misses at most. The claim wait keeps
       claim-only headers from spending it, but the misses that drain it on
       stress seed 2,930 are admitted by their own bits, and the seed still
       misses.
     - ``make accuracy`` (stress seed 2,930, missed)
   * - RR-22
     - The claim admits every miss of the source that was refused last,
       whether it is a scanner or not. A benign source that has lost its way
       and revisits its destinations then spends a step of the candidate at
       every header instead of at its admitted ones. On stress seed 3,668 a
       scanner in the way beside an established scanner, at 18 ones, is
       taken to an activity of 0 by four headers of one benign source that
       its own admission bits refuse, and the next admitted miss replaces it
       before its 67th header. Its last slot, taken at its 78th header, sets
       43 ones. The rule before the claim admits none of the four headers,
       and the scanner crosses.
     - serious
     - The claim wait. Beside an established way a header admitted only by
       the claim leaves an active candidate alone, so a returning source
       spends it only at its admitted headers, and the scanner of stress seed
       3,668 is blocked. Beside a way that is not established a claim-only
       header still refuses and spends one step (RR-28).
     - Sequential model, stress seed 3,668
   * - RR-23
     - The claim is matched by every source of its set with the same 4-bit
       tag. It has no stamp, so it also admits misses after the window of the
       refusal, or after a window-salt change has given the set other
       sources. Such a header is admitted where its own admission bits refuse
       it, spends a step of the candidate's activity or replaces it, and
       starts its source's count before the lead of 7 destinations that the
       threshold conversion assumes. On the stress variant of seeds 2,001 to
       3,000, 573 of the 2,464 misses per trace that a claim admits belong to
       a source other than the one that wrote the claim. No benign source is
       blocked on any trace, because none has more than 32 destinations.
     - minor
     - None. A wider tag needs a tenth macro per copy, because the row of
       351 bits fills nine 39-bit macros exactly.
     - Sequential model, stress seeds 2,001 to 3,000
   * - RR-24
     - The Sketch section with the claim still says that the rate of
       admission is fixed, and the threshold conversion still takes 7
       destinations as the mean lead, although a claim admits misses beyond
       the one destination in eight.
     - minor
     - The Sketch section no longer calls the rate fixed, and it says that
       the lead of 7 counts admission bits alone and that a claim can admit
       a source earlier.
     - Reading
   * - RR-25
     - A candidate that is not established beside an established way drops
       to 0 at its first refusal, whatever its activity. The refused source's
       next header of any destination matches the claim, finds the candidate
       inactive and replaces it. A counting way there keeps its place only
       when it sets a new bit between two headers of the other source, so its
       protection depends on header rates rather than on whether it is still
       counting. With a stopped way of 17 ones, a scanner at 7 ones and an
       activity of 3, then one admitted and one other header of a benign
       source, the present rule misses the scanner, and both earlier rules
       block it. In one-set mixes of 4,000 scanners beside a stopped way of 20
       or 30 ones, with a benign neighbour that revisits few destinations,
       the present rule misses 5 to 857 scanners per mix. That is more than
       the claim rule in every mix, and more than the rule before the claim
       when the neighbour sends about as often as the scanner (857 against
       477 for 8 destinations in 128 headers).
     - serious
     - None. The Sketch section states the behaviour.
     - One-set sequences, not in the project
   * - RR-26
     - The case of RR-17 misses under the present rule. Over three draws of
       the same one-set sequences, the present rule misses 60, 61 and 41 of
       4,000 scanners, the claim rule 55, 51 and 52 and the rule before the
       claim 6, 2 and 2. On late stress seed 4,206 two late scanners share a
       set with an established benign source of 16 ones that has stopped.
       Each admitted miss of one scanner refuses the other, the refusal takes
       the young holder to 0, and the claim lets the refused scanner replace
       it at its next header. Scanner 198.207.104.9 is missed, although it
       would reach 85 ones with a slot of its own. The rule before the claim
       blocks both scanners.
     - serious
     - None. The only change found that blocks late stress seed 4,206, a
       claim-only header that never allocates beside an established way,
       misses late stress seed 1,230.
     - ``make accuracy`` (late stress seed 4,206, missed)
   * - RR-27
     - The level start does not protect the new slot. At an equal activity
       of 1 the newest flag is not read, and the way with fewer ones is the
       candidate, which is the new slot of one bit whenever the holder has
       more. The next admitted miss is refused by the new slot and takes it to
       0, and the refused source replaces it at its next header, so the state
       of RR-18 is only put off by one header. With a stopped holder of 5
       ones, the scanner's take and then one admitted and one other header of
       a benign source, the present rule and the claim rule miss the scanner
       and the rule before the claim blocks it. With one scanner header
       between the two benign headers the present rule blocks it. The
       sentence of the Sketch section that a new slot is not replaced by the
       next admitted miss before its holder has had a chance to count does
       not hold once the start is level.
     - moderate
     - None. The Sketch section now states the case and limits the
       sentence to a new slot at 0. Four one-set mixes of 4,000 scanners beside a stopped holder of
       5 or 10 ones gave no miss under the present rule.
     - One-set sequences, not in the project
   * - RR-28
     - The claim wait applies only beside an established way. Beside a way
       that is not established a claim-only header still refuses and spends
       one step per header, as in RR-19 and RR-22. A set holds one claim, so
       a second refusal in the set overwrites it, and the source refused first
       then waits for its next admitted destination. On stress seed 5,012 a
       scanner first admitted at its 64th header (48 ones with a slot of its
       own) is refused by a young benign way beside another that is not
       established. A benign source is refused 843 headers later and takes
       the claim, the scanner is next admitted at its 73rd header and ends
       with 44 ones. The rule before the claim misses it by the case of RR-20.
     - moderate
     - None.
     - ``make accuracy`` (stress seed 5,012, missed)
   * - RR-29
     - The Sketch section says that after a take the two ways are level and
       the next admitted miss is refused, which is not true of a claim-only
       header beside an established holder, because that header waits. The
       Sketch section still holds the text of RR-24. A claim also outlives a
       crossing that frees the claimed way, and the claimant then takes the
       freed way with any header within the window, which is a case of RR-23.
     - minor
     - The Sketch section names the claim wait and no longer calls the rate
       of admission fixed. The claim that outlives a crossing is unchanged.
     - Reading

The traces that miss a scanner by replacement are counted below for each
rule, per variant (accuracy, late, stress and late stress). A trace misses by
replacement when a missed scanner would reach 46 ones with a slot of its own
from its first admitted destination, and by admission alone otherwise. The
rule before the claim and the claim rule were chosen on seeds 1 to 2,000, and
the present rule on seeds 1 to 4,000. Seeds 4,001 to 6,000 took part in no
choice. Each range of 2,000 seeds holds 2,000 traces per variant, seeds 4,001
to 4,500 hold 500 and seeds 4,501 to 6,000 hold 1,500.

.. list-table::
   :header-rows: 1

   * - Seeds
     - Rule
     - Accuracy
     - Late
     - Stress
     - Late stress
   * - 1 to 2,000
     - Before the claim
     - 2
     - 0
     - 2
     - 1
   * - 1 to 2,000
     - Claim rule
     - 0
     - 0
     - 0
     - 0
   * - 1 to 2,000
     - Present
     - 0
     - 0
     - 0
     - 0
   * - 2,001 to 4,000
     - Before the claim
     - 1
     - 0
     - 4
     - 2
   * - 2,001 to 4,000
     - Claim rule
     - 0
     - 0
     - 2
     - 4
   * - 2,001 to 4,000
     - Present
     - 0
     - 0
     - 1
     - 1
   * - 4,001 to 4,500
     - Before the claim
     - 0
     - 0
     - 0
     - 0
   * - 4,001 to 4,500
     - Claim rule
     - 0
     - 0
     - 1
     - 1
   * - 4,001 to 4,500
     - Present
     - 0
     - 0
     - 0
     - 1
   * - 4,501 to 6,000
     - Before the claim
     - 2
     - 0
     - 3
     - 3
   * - 4,501 to 6,000
     - Claim rule
     - 0
     - 1
     - 1
     - 1
   * - 4,501 to 6,000
     - Present
     - 0
     - 0
     - 1
     - 1

On the tuning seeds 1 to 4,000 the present rule misses by replacement on 2
traces, against 12 for the rule before the claim and 6 for the claim rule. On
the seeds 4,001 to 6,000 that took part in no choice it misses on 3 traces
(stress seed 5,012, late stress seeds 4,206 and 5,681), against 8 and 5. On
seeds 4,001 to 4,500 alone it misses one trace more than the rule before the
claim. The counts are small, so they show a direction rather than a rate.

The misses by admission alone are the same seeds under all three rules: 13
per variant on seeds 1 to 2,000, seeds 2,087 and 2,613 on seeds 2,001 to
4,000, seeds 4,001, 4,100, 4,406 and 4,409 on seeds 4,001 to 4,500, and seeds
4,671 and 4,718 on seeds 4,501 to 6,000, except that both claim rules block
the stress variant of seed 4,671. No benign or extra source is blocked on any
of these traces under any rule. The figures of seeds 2,001 to 4,000 follow,
2,000 traces per variant and rule, with the worst writes per benign header on
seed 3,098 in every row. The claim rule blocks every scanner of trace seed
2,363 and stress seeds 2,059, 3,142 and 3,397 and late stress seed 3,142, and
it misses stress seed 3,668 and late stress seeds 2,059, 2,979 and 3,374,
which the rule before the claim blocks. On seeds 2,001 to 3,000 the claim
rule refuses 397 misses per accuracy trace and 5,382 per stress trace,
against 7 and 61, mostly in place of replacements, so the writes per benign
header rise by about 0.001.

.. list-table::
   :header-rows: 1

   * - Variant
     - Rule
     - Traces missing a scanner
     - By replacement (seeds)
     - By admission alone
     - Worst writes per benign header
     - Most benign sources blocked
   * - Accuracy
     - Before the claim
     - 3
     - 1 (2,363)
     - 2
     - 0.1196
     - 0
   * - Accuracy
     - Claim rule
     - 2
     - 0
     - 2
     - 0.1205
     - 0
   * - Accuracy
     - Present
     - 2
     - 0
     - 2
     - 0.1207
     - 0
   * - Late
     - Before the claim
     - 2
     - 0
     - 2
     - 0.1196
     - 0
   * - Late
     - Claim rule
     - 2
     - 0
     - 2
     - 0.1205
     - 0
   * - Late
     - Present
     - 2
     - 0
     - 2
     - 0.1207
     - 0
   * - Stress
     - Before the claim
     - 6
     - 4 (2,059, 2,930, 3,142, 3,397)
     - 2
     - 0.1326
     - 0
   * - Stress
     - Claim rule
     - 4
     - 2 (2,930, 3,668)
     - 2
     - 0.1339
     - 0
   * - Stress
     - Present
     - 3
     - 1 (2,930)
     - 2
     - 0.1341
     - 0
   * - Late stress
     - Before the claim
     - 4
     - 2 (2,814, 3,142)
     - 2
     - 0.1327
     - 0
   * - Late stress
     - Claim rule
     - 6
     - 4 (2,059, 2,814, 2,979, 3,374)
     - 2
     - 0.1339
     - 0
   * - Late stress
     - Present
     - 3
     - 1 (2,059)
     - 2
     - 0.1341
     - 0

The figures of seeds 4,501 to 6,000 follow, 1,500 traces per variant and
rule, with the worst writes per benign header on seed 5,317 in every row but
the late variant under the claim rule (seed 4,629).

.. list-table::
   :header-rows: 1

   * - Variant
     - Rule
     - Traces missing a scanner
     - By replacement (seeds)
     - By admission alone
     - Worst writes per benign header
     - Most benign sources blocked
   * - Accuracy
     - Before the claim
     - 4
     - 2 (5,643, 5,946)
     - 2
     - 0.1194
     - 0
   * - Accuracy
     - Claim rule
     - 2
     - 0
     - 2
     - 0.1204
     - 0
   * - Accuracy
     - Present
     - 2
     - 0
     - 2
     - 0.1207
     - 0
   * - Late
     - Before the claim
     - 2
     - 0
     - 2
     - 0.1194
     - 0
   * - Late
     - Claim rule
     - 3
     - 1 (5,295)
     - 2
     - 0.1203
     - 0
   * - Late
     - Present
     - 2
     - 0
     - 2
     - 0.1207
     - 0
   * - Stress
     - Before the claim
     - 5
     - 3 (5,012, 5,643, 5,946)
     - 2
     - 0.1323
     - 0
   * - Stress
     - Claim rule
     - 2
     - 1 (5,012)
     - 1
     - 0.1332
     - 0
   * - Stress
     - Present
     - 2
     - 1 (5,012)
     - 1
     - 0.1334
     - 0
   * - Late stress
     - Before the claim
     - 5
     - 3 (5,333, 5,681, 5,930)
     - 2
     - 0.1323
     - 0
   * - Late stress
     - Claim rule
     - 3
     - 1 (5,681)
     - 2
     - 0.1332
     - 0
   * - Late stress
     - Present
     - 3
     - 1 (5,681)
     - 2
     - 0.1334
     - 0

Volumetric meter
----------------

The meter's plan was reviewed before design work by a reviewer who had no
part in it and read the requirements, the scan detector's architecture and
the plan. The reviewer worked cases through the plan and recomputed its
budgets. The meter's specification carries every fix. Scenario names refer
to the test plan in the Volumetric meter verification document.

For VR-01, VR-02, VR-03 and VR-07 the covering scenario was run once more on
a copy of the RTL with the fix taken out, and it failed each time, as the
last column says. The fixes of VR-04, VR-05 and VR-06 change a structure
(index hash, TAT width, record layout) that cannot be taken out by one edit,
so their rows name the check that holds with the fix and were not run
without it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - VR-01
     - A prefix's auto entry has expired in way 0 but is not released yet,
       and way 1 is free. A header of the prefix reaches the threshold and
       inserts into way 1, so the key is held twice, and a later release or
       delete leaves it listed. A software insert of an expired key does the
       same.
     - serious
     - An insert first looks for its own key. An expired, unreleased copy is
       reused in place with a release record, then an insert record.
     - ``expired_beside_free``. Without the reuse step the run stops at the
       policer's duplicate-key assertion (``a_row_keys_unique``).
   * - VR-02
     - A 1 Gb/s profile with a tolerance of one 1,500-byte frame passes the
       frames at 0 and 1.2 us under the test "TAT at most now plus
       tolerance", 3,000 bytes in 1.2 us against a bound of 1,650.
     - serious
     - A header conforms when max(TAT, now) plus its cost is at most now plus
       the tolerance. The cost unit precomputes now plus tolerance minus cost
       for every profile, so S8 still compares and adds once.
     - ``burst_bound``. Under the plainer test the second frame's verdict
       is conforming instead of exceeding.
   * - VR-03
     - A 64-bit key cannot hold an IPv6 /64 prefix and a tag, so two /64
       prefixes share an entry, or a static source entry polices
       destination-keyed headers after a direction commit.
     - serious
     - The key is 72 bits, 64 prefix bits and a tag of family, direction and
       length, through the key unit, hashes, entries, registers and records.
     - ``ipv6_direction``. With the tag cleared the run stops in its first
       cycle at the key unit's tag assertion, before the scenario's own
       checks.
   * - VR-04
     - Indexes taken from the low bits of the plain remainder ignore key bits
       12 to 31, so with IPv4 addresses there the four rows act as one and
       about 0.5% of light prefixes are listed.
     - serious
     - Indexes come from the encoder's remainder of the key times x^32. The
       generator checks full rank of every index on the varying key bits for
       every rotation and key mode, and that the four rows together are
       injective on IPv4 /32 keys.
     - ``scripts/gen_hash_pkg.py --check``, ``row_collision``
   * - VR-05
     - Headers every cycle leave no free cycle, so no scan op runs. Once a
       policer overdue limit has passed, every TAT reads as now and a prefix
       at ten times its rate conforms on every header.
     - serious
     - TAT is kept on the 64-bit monotonic nanosecond clock with 8
       fractional bits, which cannot wrap, so the policer needs no overdue
       rule and no scan catch-up.
     - ``starve_policing``
   * - VR-06
     - An insert record of key, profile, estimate and expiry does not fit one
       128-bit beat.
     - minor
     - Records stay one beat. The insert record leaves out the expiry, which
       software derives from the hold time.
     - Every scenario's record check
   * - VR-07
     - A listed prefix is re-inserted by software with a 1 ms hold. A header
       accepted just after the next tick skips the sketch at S4 under the old
       expiry and is unlisted at S8 under the new one, with no counters to
       count in.
     - minor
     - No header skips the sketch while a software policer insert or delete
       is anywhere between S0 and S9.
     - ``sw_shorten_hold``. Without the rule the run stops at the sketch's
       assertion that an unlisted header at S8 has read its counters
       (``a_unlisted_read``).

SYN-cookie proxy
----------------

The proxy's plan was reviewed before design work by a reviewer who had no
part in it and read the requirements and the plan. The reviewer followed
handshakes, data and resets through the plan and checked its budgets. The
round stage, the commit stage, the 64 flow-table macros, about 23 cycles of
latency against 32 and the event FIFO room were found sound. The proxy's
specification carries every fix. Scenario names refer to the test plan in
the SYN-cookie proxy verification document.

For SR-01, SR-02, SR-03, SR-05, SR-06 and SR-07 the fix was taken out of a
copy of the tree by the smallest RTL edit that brings back the plan's
behaviour. The proxy testbench was built from the copy and the covering
scenarios were run on it with ``dv/syn/run_tests.py --only``. The product RTL
has no switch for any of these edits. The last column gives the edit, the
scenario and the check that fails on the copy. Every one of these scenarios
passes on the real tree. The testbench compares every verdict and record
with the reference model, so a run on a copy fails at the first verdict or
record where the two differ, unless an assertion of the RTL stops it first.
Where an assertion stopped the run, a second copy was made without that
assertion to show the comparison failing as well.

The same scenarios had been run before with the fix taken out of a copy of
the reference model, because the proxy's verifiers work from the
specification and do not read its RTL. Those runs are kept in the rows where
they show the effect at the TCP endpoint models, which the testbench does
not run. The fixes of SR-04 and SR-08 are structures (the record width and
the verdict FIFO depth) that one edit cannot take out, so their rows name
the checks that hold with them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-01
     - A service moves from bypass to protect mode and the grace period
       starts. A client's valid ACK is learned as PASSTHRU and passed to a
       server that never saw a SYN, which resets it. Every spoofed ACK of
       the grace period is learned as well, so about 16,384 of them (55 us
       of flood) fill the table and every later valid cookie is refused.
     - serious
     - During the grace period an inbound ACK-bearing header is checked for
       a cookie first. A valid cookie inserts OPENING and a failing one
       passes with no insert. Learning inserts only from outbound headers.
     - ``grace_protect``, ``flood_trace``. The copy's ``shm_syn_decide``
       learns an inbound ACK of a protected service in the grace period as
       PASSTHRU before any cookie check. ``grace_protect`` stops at the flow
       table's assertion ``a_learned_outbound`` on the first learned inbound
       ACK. Without that assertion and ``a_failing_ack_no_write`` it fails
       with 157 mismatches. An established flow is inserted from its inbound
       ACK 250 cycles before the model learns it from an outbound header,
       and inbound ACKs that the model passes as grace pass are passed as
       tracked. In ``flood_trace`` (38 mismatches) an ACK with a valid
       cookie is learned instead of getting OPEN, and later SYN-ACKs that
       the model establishes are passed as tracked without an offset. On
       the copy of the model the scenario failed its check that no spoofed
       ACK is inserted.
   * - SR-02
     - An off-path attacker sends RSTs with a client's address over its
       ephemeral ports. The matching OPEN flow moves to CLOSING while the
       server ignores the out-of-window RST, and the entry expires one close
       timeout later although the connection is live. A spoofed SYN on the
       CLOSING entry released it at once.
     - serious
     - A SYN never writes the table, and a new connection reuses a CLOSING
       way only through a valid cookie. A CLOSING entry reached by an RST
       returns to OPEN on its next header other than an RST, and every
       header of a CLOSING flow refreshes it with the close timeout.
     - ``spoofed_rst_short_close``, ``spoofed_rst_and_syn``. The copy's
       ``shm_syn_decide`` keeps an RST-reached entry in CLOSING, refreshes
       no CLOSING entry and releases a CLOSING entry on a protected SYN
       (its own assertion that a SYN never changes the table was taken out
       with the fix). ``spoofed_rst_short_close`` fails with 401 mismatches.
       After the first spoofed RST the flow's headers show the CLOSING
       column where the model has OPEN, and once the close timeout has
       passed they are passed untracked or dropped as bad cookies instead
       of forwarded. ``spoofed_rst_and_syn`` stops at the flow table's
       assertion ``a_syn_no_write`` when the spoofed SYN meets the CLOSING
       entry, and without that assertion it fails with 96 mismatches. On the
       copy of the model the client's endpoint model saw untranslated
       sequence numbers.
   * - SR-03
     - A service is added in protect mode. Its running connections have no
       entry, fail the cookie check and are dropped. A service that is
       removed leaves its proxied flows untranslated, so they break at
       once.
     - serious
     - A commit that puts a service into protect mode or changes its match
       fields starts the grace period. Every service has its own mode, and
       software drains a service in bypass mode before it disables it. The
       specification gives this procedure and what an immediate disable
       does.
     - ``service_added_and_drained``. The copy's ``shm_syn_cfg`` starts the
       grace period only when an enabled service moves from bypass to
       protect mode. The scenario fails with 6,232 mismatches, from the
       first outbound header of the added service after the commit, which
       is passed untracked where the model learns it. On the copy of the
       model the connections of the added service gave up after 12
       retransmissions at the endpoint models.
   * - SR-04
     - An insert record carries the 288-bit tuple with its cause, place,
       fingerprint, state and time, about 394 bits, which does not fit one
       256-bit beat.
     - serious
     - The event port and the event FIFO entries are 512 bits wide, and the
       FIFO (64 entries) is in the budget table.
     - Structural. Every scenario compares each 512-bit record with the
       model's, tuple included (``every_ack`` has 3,000 insert records), and
       the flood traces check the tuple of every insert record.
   * - SR-05
     - A slot-length commit from 1 s to 4 s moves the slot from ms>>10 to
       ms>>12, so the ACK of every SYN answered in the last round trip fails
       its MAC. At the millisecond wrap the previous slot of slot 0 is taken
       as 0xFFFFFFFF and the cookies of the last slot fail.
     - serious
     - The slot number is a 32-bit counter that advances when the current
       slot length has elapsed. A new length applies from the next advance,
       and the previous slot is the counter minus one modulo 2^32.
     - ``slot_commit_handshakes``, ``slot_length_commit``, ``slot_wrap``.
       A copy of ``shm_syn_age`` that takes the slot as the millisecond
       clock shifted right by 10 plus log2 of the active length fails both
       commit scenarios from their first SYN-ACK, because that slot does not
       follow the counter even before the commit, and stops at
       ``a_slot_step`` when the commit moves the slot back. A second copy
       keeps the counter but renumbers the slot at a length change (slot
       times old length over new length) and has no ``a_slot_step``. Its
       SYN-ACKs agree with the model up to the commit, and then the ACKs
       that follow the commit are dropped as bad cookies
       (``slot_commit_handshakes``, 41 mismatches, and
       ``slot_length_commit``, 13 mismatches with ``SLOT_NOW`` read as 2
       where 3 is expected). ``slot_wrap`` passes on both copies. It checks
       the previous slot of counter slot 0, and the fault at the millisecond
       wrap needs a scenario whose millisecond clock passes 2^32, which no
       scenario has.
   * - SR-06
     - Direction came from the addresses alone, so an outside host that
       sends with a protected server's source address is taken for the
       server. A forged SYN-ACK sets a wrong offset on an OPENING flow, a
       forged RST releases it, and forged outbound headers can be learned.
     - serious
     - Every ingress port is classed outside or inside. Inbound headers
       must come from an outside port and outbound headers from an inside
       port. A header from an outside port with a service's source address
       is dropped as spoofed.
     - ``forged_server_on_opening``, ``outside_source``. The copy's
       ``shm_syn_class`` ignores the port classes, so a header is inbound
       when its destination matches a service and outbound when only its
       source does. In ``forged_server_on_opening`` (39 mismatches) the
       forged SYN-ACK establishes its flow with a wrong offset instead of
       being dropped as spoofed, the forged RST resets the other flow and
       writes a release record, and the real SYN-ACKs then get the wrong
       offset or pass untracked. In ``outside_source`` (6 mismatches) the
       forged headers are forwarded, and the forged SYN-ACK establishes the
       flow again. On the copy of the model the client's endpoint model saw
       wrong sequence numbers.
   * - SR-07
     - The proxy's SYN to the server is lost. Every retransmission of the
       client meets OPENING and is dropped, so the connection hangs until
       the handshake timeout.
     - minor
     - In OPENING an inbound header with a valid cookie gets OPEN again, so
       the editor sends the SYN again.
     - ``lost_syn_recovered``. The copy's ``shm_syn_decide`` drops an
       inbound ACK with a valid cookie on OPENING. The scenario fails at
       both retransmitted ACKs, which the copy drops as OPENING where the
       model gives OPEN again. On the copy of the model the connections
       completed only after the handshake timeout.
   * - SR-08
     - A verdict FIFO shallower than the items in flight makes the credit
       rule close the input while verdict ready is high.
     - minor
     - The verdict FIFO (``VFIFO_DEPTH``, 32 entries) is deeper than the 23
       headers in flight.
     - Structural. The flood and capacity traces accept 200,000 headers in
       200,000 consecutive cycles with verdict ready high, and ``every_syn``
       checks that its 3,000 SYNs are taken without a stall.

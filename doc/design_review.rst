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

Shamisen-SCD interface
======================

Shamisen-SCD has one clock (``i_clk``) and one synchronous active-low reset
(``i_rst_n``). Every input is sampled on the rising edge of ``i_clk`` and every
output is driven from it. Cycle numbers in this document count rising edges,
and "cycle c" is the clock period that ends with edge c. A transfer on an
AXI4-Stream or AXI4-Lite channel happens in a cycle in which both valid and
ready are high.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 333 MHz target
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_s_axis_desc_tvalid``
     - in
     - 1
     - Descriptor valid
   * - ``o_s_axis_desc_tready``
     - out
     - 1
     - Descriptor ready
   * - ``i_s_axis_desc_tdata``
     - in
     - 352
     - Descriptor (see Descriptor)
   * - ``i_time_ns``
     - in
     - 64
     - Nanosecond time from the chip time base, synchronous to ``i_clk``
   * - ``o_m_axis_verdict_tvalid``
     - out
     - 1
     - Verdict valid
   * - ``i_m_axis_verdict_tready``
     - in
     - 1
     - Verdict ready
   * - ``o_m_axis_verdict_tdata``
     - out
     - 16
     - Verdict (see Verdict)
   * - ``o_m_axis_event_tvalid``
     - out
     - 1
     - Event record valid
   * - ``i_m_axis_event_tready``
     - in
     - 1
     - Event record ready
   * - ``o_m_axis_event_tdata``
     - out
     - 128
     - Event record (see Event records)
   * - ``i_s_axi_cfg_aw*``
     - in/out
     - 12-bit address
     - AXI4-Lite write address (``awvalid``, ``awready``, ``awaddr``, ``awprot``)
   * - ``i_s_axi_cfg_w*``
     - in/out
     - 32-bit data
     - AXI4-Lite write data (``wvalid``, ``wready``, ``wdata``, ``wstrb``)
   * - ``o_s_axi_cfg_b*``
     - out/in
     - 2-bit response
     - AXI4-Lite write response (``bvalid``, ``bready``, ``bresp``)
   * - ``i_s_axi_cfg_ar*``
     - in/out
     - 12-bit address
     - AXI4-Lite read address (``arvalid``, ``arready``, ``araddr``, ``arprot``)
   * - ``o_s_axi_cfg_r*``
     - out/in
     - 32-bit data
     - AXI4-Lite read data (``rvalid``, ``rready``, ``rdata``, ``rresp``)

Inputs take the prefix ``i_`` and outputs ``o_``, followed by the AXI signal
name, so the descriptor valid is ``i_s_axis_desc_tvalid`` and the register
write ready is ``o_s_axi_cfg_awready``. The streams carry no ``tlast``,
``tkeep`` or ``tuser``.

Descriptor
----------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 127:0
     - ``src_addr``
     - Source address. An IPv4 address is in bits 31:0 and bits 127:32 are
       ignored.
   * - 255:128
     - ``dst_addr``
     - Destination address, laid out like the source
   * - 256
     - ``ipv4``
     - 1 for IPv4, 0 for IPv6
   * - 263:257
     - reserved
     - Ignored
   * - 279:264
     - ``src_port``
     - Source port (carried, not used)
   * - 295:280
     - ``dst_port``
     - Destination port
   * - 303:296
     - ``protocol``
     - IP protocol number
   * - 319:304
     - ``ingress_port``
     - Ingress port (carried, not used)
   * - 335:320
     - ``frame_len``
     - Frame length in bytes, used by the volumetric meter. Ignored.
   * - 351:336
     - reserved
     - Ignored

Verdict
-------

Every accepted descriptor produces exactly one verdict, in acceptance order.
With ``i_m_axis_verdict_tready`` held high the verdict of a descriptor accepted
in cycle t is valid in cycle t + 11, for every descriptor.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``action``
     - 0 pass, 1 mark, 2 drop, 3 mirror
   * - 5:2
     - ``reason``
     - See the reason table
   * - 15:6
     - ``seq``
     - Number of descriptors accepted before this one since reset, modulo 1024

.. list-table::
   :header-rows: 1

   * - Reason
     - Name
     - Action
     - Meaning
   * - 0
     - counted
     - pass
     - The header was counted in the sketch (or its bit was already set) and
       did not cross the threshold
   * - 1
     - untracked
     - pass
     - The header missed the sketch, and neither the admission rule nor
       the claim of its set admitted it, both ways of its set held reported
       slots, or it was refused because the way it would replace was active
   * - 2
     - not counted
     - pass
     - The counted field is a port, the protocol carries no ports and the
       header did not hit a reported slot
   * - 3
     - listed
     - block
     - The source holds a live blacklist entry
   * - 4
     - crossing
     - block
     - The header crossed the threshold, or hit a reported slot, and its
       blacklist insert succeeded
   * - 5
     - refused
     - block
     - The header crossed the threshold and its insert was refused
   * - 6
     - reported
     - block
     - The header hit a reported slot and the retried insert was refused

"Block" is the configured action (mark, drop or mirror) of the
configuration bank that the header carries.

Event records
-------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - ``kind``
     - 1 insert, 2 release, 3 overflow
   * - 7:4
     - ``cause``
     - See the cause table
   * - 9:8
     - ``way``
     - Blacklist way (0 for an overflow)
   * - 15:10
     - reserved
     - 0
   * - 31:16
     - ``set``
     - Blacklist set, zero-extended
   * - 95:32
     - ``key``
     - Canonical 64-bit source key
   * - 127:96
     - ``expiry``
     - Expiry in milliseconds: the new entry's (insert), the removed entry's
       (release), or the one the refused entry would have had (overflow)

.. list-table::
   :header-rows: 1

   * - Kind
     - Cause
     - Meaning
   * - insert
     - 0
     - Insert by a header that crossed the threshold
   * - insert
     - 1
     - Insert by software
   * - insert
     - 2
     - Insert retried by a header that hit a reported slot
   * - release
     - 0
     - Expired entry removed by a scan op
   * - release
     - 1
     - Expired entry of the same key refreshed by an insert
   * - release
     - 2
     - Expired entry of another key replaced by an insert
   * - release
     - 3
     - Entry deleted by software
   * - overflow
     - 0
     - Insert refused because the set holds four live entries
   * - overflow
     - 1
     - Insert refused because the item was hashed under an older blacklist
       salt

Records of one item leave in the order release, then insert. The releases of
one scan op leave in way order.

Register map
------------

Registers are 32 bits wide at 4-byte aligned byte addresses. A write with
``wstrb`` other than ``4'hf``, a write to a read-only or unmapped address, a
write of a value outside a register's range, and a read of an unmapped address
return SLVERR and change nothing. An address with either of its two low bits
set is unmapped. A read that returns SLVERR returns zero data. Ranges are
checked on the whole 32-bit value. Bits outside the defined fields of
``MODE``, ``CTRL``, ``STICKY`` and ``OP_CMD`` are ignored on write and read as
zero. ``awprot`` and ``arprot`` are ignored.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x53434410
     - [31:8] block identifier 0x534344 ("SCD" in ASCII), [7:4] major
       version, [3:0] minor version. The version is 1.0.
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - [0] initialization done, [1] commit pending, [2] window salt pending,
       [3] software op busy, [4] active bank
   * - 0x008
     - ``STICKY``
     - W1C
     - 0
     - [0] event record lost, [1] overdue sketch set seen, [2] time base step
       seen
   * - 0x00C
     - ``CTRL``
     - WO
     - 0
     - [0] commit the shadow configuration, [1] stage the window salt. Reads
       return 0.
   * - 0x010
     - ``MODE``
     - RW
     - 0x10
     - Shadow. [0] IPv4 key is the /24 prefix, [1] IPv6 key is the /128 fold,
       [3:2] counted field (0 destination address, 1 destination port, 2
       pair; 3 is refused), [5:4] block action (1 mark, 2 drop, 3 mirror; 0
       is refused)
   * - 0x014
     - ``WINDOW_MS``
     - RW
     - 1000
     - Shadow. Window length in milliseconds, 1 to 60,000
   * - 0x018
     - ``THRESHOLD``
     - RW
     - 50
     - Shadow. Ones-count at which a source crosses, 1 to the bitmap width
       (6 at the formal size)
   * - 0x01C
     - ``BLOCK_MS``
     - RW
     - 60000
     - Shadow. Block duration in milliseconds, 1 to 2^31 - 1
   * - 0x020
     - ``SCAN_INTERVAL``
     - RW
     - 64
     - Shadow. Cycles between due scan ops, 4 to 2,048
   * - 0x030
     - ``ACTIVE_MODE``
     - RO
     - 0x10
     - ``MODE`` of the active bank
   * - 0x034
     - ``ACTIVE_WINDOW_MS``
     - RO
     - 1000
     - ``WINDOW_MS`` of the active bank
   * - 0x038
     - ``ACTIVE_THRESHOLD``
     - RO
     - 50
     - ``THRESHOLD`` of the active bank
   * - 0x03C
     - ``ACTIVE_BLOCK_MS``
     - RO
     - 60000
     - ``BLOCK_MS`` of the active bank
   * - 0x040
     - ``ACTIVE_SCAN_INTERVAL``
     - RO
     - 64
     - ``SCAN_INTERVAL`` of the active bank
   * - 0x050
     - ``WSALT_LO``
     - RW
     - 0
     - Window salt to stage, bits 31:0
   * - 0x054
     - ``WSALT_HI``
     - RW
     - 0
     - Window salt to stage, bits 63:32
   * - 0x058
     - ``BSALT_LO``
     - RW
     - 0
     - Blacklist salt, bits 31:0. Refused while the blacklist holds a valid
       entry.
   * - 0x05C
     - ``BSALT_HI``
     - RW
     - 0
     - Blacklist salt, bits 63:32. Refused likewise.
   * - 0x060
     - ``BSALT_GEN``
     - RO
     - 0
     - [3:0] blacklist salt generation
   * - 0x080
     - ``OP_KEY_LO``
     - RW
     - 0
     - Software op key, bits 31:0
   * - 0x084
     - ``OP_KEY_HI``
     - RW
     - 0
     - Software op key, bits 63:32
   * - 0x088
     - ``OP_ARG``
     - RW
     - 0
     - Blacklist insert duration in milliseconds, 0 to 2^31 - 1 (0 uses
       ``BLOCK_MS`` of the active bank)
   * - 0x08C
     - ``OP_CMD``
     - RW
     - 0
     - [2:0] op code. A write starts the op. Refused while an op is busy or
       for codes 0 and 7.
   * - 0x090 to 0x09C
     - ``OP_BITMAP0`` to ``OP_BITMAP3``
     - RW
     - 0
     - Bitmap for a sketch insert, bits 31:0 to 127:96
   * - 0x0A0
     - ``OP_STATUS``
     - RO
     - 0
     - [0] busy, [1] done, [6:4] result, [9:8] way, [31:16] set
   * - 0x0A4
     - ``OP_RES_EXPIRY``
     - RO
     - 0
     - Expiry of the entry found by a blacklist op
   * - 0x0A8
     - ``OP_RES_SLOT``
     - RO
     - 0
     - Sketch op result: [7:0] ones-count, [8] reported, [23:16] stamp
   * - 0x0B0 to 0x0BC
     - ``OP_RES_BITMAP0`` to ``OP_RES_BITMAP3``
     - RO
     - 0
     - Bitmap found by a sketch read
   * - 0x100
     - ``CNT_HEADERS``
     - RO
     - 0
     - Descriptors accepted
   * - 0x104 to 0x110
     - ``CNT_PASS``, ``CNT_MARK``, ``CNT_DROP``, ``CNT_MIRROR``
     - RO
     - 0
     - Verdicts formed, by action
   * - 0x114
     - ``CNT_INSERT``
     - RO
     - 0
     - Insert records produced
   * - 0x118
     - ``CNT_RELEASE``
     - RO
     - 0
     - Release records produced
   * - 0x11C
     - ``CNT_OVERFLOW``
     - RO
     - 0
     - Overflow records produced
   * - 0x120
     - ``CNT_EVT_LOSS``
     - RO
     - 0
     - Records dropped because the event FIFO was full
   * - 0x124
     - ``CNT_SCAN_WAIT``
     - RO
     - 0
     - Cycles in which a due scan op waited
   * - 0x128
     - ``CNT_TIME_STEP``
     - RO
     - 0
     - Steps of the time base that re-anchored the millisecond clock
   * - 0x12C
     - ``BL_OCCUPANCY``
     - RO
     - 0
     - Valid blacklist entries
   * - 0x130
     - ``MS_NOW``
     - RO
     - 0
     - Millisecond clock
   * - 0x134
     - ``EPOCH``
     - RO
     - 0
     - [15:0] window epoch

Counters are 32 bits and wrap. Op codes are 1 blacklist insert, 2 blacklist
delete, 3 blacklist read, 4 sketch insert, 5 sketch delete and 6 sketch read.
Op results are 0 done, 1 not found, 2 exists, 3 full and 4 stale salt
generation. ``OP_STATUS.done`` is set when an op completes and cleared by the
next accepted ``OP_CMD`` write, which changes no other result field. The
result fields keep their values until the next op completes. ``OP_CMD`` reads
back the last accepted op code. ``OP_BITMAP`` registers hold 32 bits each and
are cut to the bitmap width when ``OP_CMD`` captures them, and
``OP_RES_BITMAP`` bits above the bitmap width read as zero. Every accepted
write of ``BSALT_LO`` or ``BSALT_HI`` advances the generation by one, so a
full 64-bit salt advances it by two. A ``CTRL`` write refused because a commit
is pending also drops its window salt bit. The C header ``sw/shm_regs.h``
carries the same map.

Register timing
---------------

The slave takes a write when ``awvalid`` and ``wvalid`` are both high and
``bvalid`` is low, so ``awready`` and ``wready`` rise together. The write
takes effect at the end of that cycle and ``bvalid`` rises in the next cycle.
The next write is therefore taken in the cycle after the B handshake at the
earliest. A read is taken when ``arvalid`` is high and ``rvalid`` is low, and
the next read in the cycle after the R handshake at the earliest. The R beat
of a read whose AR handshake is in cycle a carries the registers as they are
in cycle a, and ``rvalid`` rises in cycle a + 1. The value is held while
``rready`` is low. The write and read channels are independent, so a read
taken in the cycle of a write to the same register returns the old value and a
read taken in the next cycle returns the new one.

Every register changes only at a clock edge. A field that changes at the end
of cycle c holds the new value in cycle c + 1, so a read whose AR handshake is
in cycle c or earlier returns the old value and a read whose AR handshake is
in cycle c + 1 or later returns the new one. The table gives that first cycle
for every field that changes without a write to it. In the table, t is the
cycle in which an item is accepted or injected (S0), so the item is at Sk in
cycle t + k, and N is the number of sketch sets. A counter that counts
several events in one cycle adds all of them in that cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Event
     - First read with the new value
   * - ``CNT_HEADERS``
     - Descriptor accepted in cycle t
     - t + 1
   * - ``CNT_PASS`` to ``CNT_MIRROR``
     - Verdict of a header accepted in cycle t, formed at S10
     - t + 11
   * - ``CNT_INSERT``, ``CNT_RELEASE``, ``CNT_OVERFLOW``
     - Record produced at S8 of an item of cycle t, counted at S9
     - t + 10
   * - ``CNT_EVT_LOSS``, ``STICKY[0]``
     - Record of an item of cycle t dropped at the FIFO entry at the end of
       cycle t + 9
     - t + 10
   * - ``BL_OCCUPANCY``
     - Entry stored or cleared by a decision at S8 of an item of cycle t
     - t + 9
   * - ``OP_STATUS`` result, way and set, ``OP_RES_*``
     - Software op injected in cycle t, result at S9
     - t + 10
   * - ``OP_STATUS[0]``, ``STATUS[3]`` set
     - ``OP_CMD`` write taken in cycle w
     - w + 1
   * - ``OP_STATUS[0]``, ``STATUS[3]`` clear, ``OP_STATUS[1]`` set
     - Software op injected in cycle t
     - t + 10
   * - ``OP_STATUS[1]`` clear, ``OP_CMD``
     - ``OP_CMD`` write taken in cycle w
     - w + 1
   * - ``CNT_SCAN_WAIT``
     - Cycle c in which the due counter is not zero and no scan op is
       injected
     - c + 1
   * - ``CNT_TIME_STEP``, ``STICKY[2]``
     - Cycle c in which ``i_time_ns`` has stepped against cycle c - 1
     - c + 1
   * - ``STICKY[1]``
     - Cycle c in which the overdue condition of Scanning in the
       specification holds
     - c + 1
   * - ``STICKY`` clear
     - ``STICKY`` write taken in cycle w, for a flag not set again in cycle w
     - w + 1
   * - ``MS_NOW``
     - Millisecond tick in cycle c
     - c + 1
   * - ``EPOCH``
     - Window end in cycle c
     - c + 1
   * - ``STATUS[0]``
     - Initialization done
     - N + 11, counted from the first cycle with ``i_rst_n`` high
   * - ``STATUS[1]`` set
     - ``CTRL[0]`` write taken in cycle w
     - w + 1
   * - ``STATUS[1]`` clear, ``STATUS[4]``, ``ACTIVE_*``
     - Commit applied at the end of cycle p
     - p + 1
   * - ``STATUS[2]`` set
     - ``CTRL[1]`` write taken in cycle w
     - w + 1
   * - ``STATUS[2]`` clear
     - Window end in cycle e that applies the staged salt
     - e + 1
   * - ``BSALT_GEN``
     - ``BSALT_LO`` or ``BSALT_HI`` write taken in cycle w
     - w + 1

Note that ``BL_OCCUPANCY`` leads the record counters by one cycle. It is
updated with the decision at S8, so a blacklist salt write in the cycle that
an entry is written at S9 is already refused. A write in the cycle of the S8
decision that stores the entry is refused too, because that insert was
decided with the old generation.

Descriptor flow control
-----------------------

``o_s_axis_desc_tready`` in cycle c is high when all of the following hold:

* initialization is done,
* the hold flag is clear,
* the verdict FIFO count plus the number of descriptors accepted in cycles
  c - 11 to c - 1 is below 16.

The hold flag is set at the end of every cycle in which
``o_m_axis_verdict_tvalid`` is high and ``i_m_axis_verdict_tready`` is low. It
is cleared at the end of a cycle in which it is set, no new stall occurs and
the verdict FIFO is empty. With ``i_m_axis_verdict_tready`` held high the
FIFO stays empty and ``o_s_axis_desc_tready`` stays high once initialization
is done.

The verdict of the descriptor accepted in cycle t is ready for output in cycle
t + 11. It is driven on ``m_axis_verdict`` directly when the verdict FIFO is
empty and is pushed into the FIFO at the end of that cycle when the FIFO is
not empty or the port is not ready. The FIFO head is on the port whenever the
FIFO holds a verdict.

Event flow control
------------------

The records of an item accepted in cycle t enter the 64-entry event FIFO at
the end of cycle t + 9, in record order, as far as free entries allow. Free
entries are counted at the start of the cycle, so a record leaving in the
same cycle does not make room. A record that does not fit is dropped, counted
in ``CNT_EVT_LOSS``, and sets ``STICKY[0]``. ``o_m_axis_event_tvalid`` is high
whenever the FIFO holds a record. The collector's backpressure never reaches
the descriptor input.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Commit against items in flight
     - Each item carries its bank from acceptance, so it sees all old or all
       new settings. The commit waits until no item of the inactive bank is
       in flight.
   * - Software op against traffic on the same key or set
     - The op takes one pipeline slot and acts exactly between the header
       accepted before it and the header accepted after it.
   * - Second ``OP_CMD`` while an op is busy
     - SLVERR, the running op is unaffected
   * - ``CTRL.commit`` while a commit is pending
     - SLVERR
   * - Shadow register write while a commit is pending
     - Taken. It belongs to the next commit, because the commit copied the
       shadow registers when it was written.
   * - ``CTRL`` stage of the window salt while one is staged
     - Taken. The newer value replaces the staged one.
   * - Blacklist salt write
     - SLVERR while ``BL_OCCUPANCY`` is not zero, and in a cycle in which the
       S8 decision of an item stores an entry. Otherwise taken, and the
       generation advances. An insert by an item accepted before the write is
       refused with an overflow record.
   * - ``STICKY`` clear in the cycle a flag is set
     - The flag stays set.
   * - Register access during initialization
     - Every register works from the first cycle after reset. An ``OP_CMD``
       is taken and its op waits until initialization is done.
   * - Reset
     - See Reset in the specification. No port takes a transfer while
       ``i_rst_n`` is low.

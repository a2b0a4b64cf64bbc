Volumetric meter interface
==========================

The volumetric meter (``shm_vol_top``) has one clock (``i_clk``) and one
synchronous active-low reset (``i_rst_n``). Every input is sampled on the
rising edge of ``i_clk`` and every output is driven from it. Cycle numbers
count rising edges, and "cycle c" is the clock period that ends with edge c.
A transfer on an AXI4-Stream or AXI4-Lite channel happens in a cycle in which
both valid and ready are high. The ports have the names and widths of the
scan detector's, so either block can sit at the same place in the pipeline.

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

The streams carry no ``tlast``, ``tkeep`` or ``tuser``.

Descriptor
----------

The descriptor is the scan detector's, with the frame length in bits 335:320.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 127:0
     - ``src_addr``
     - Source address. An IPv4 address is in bits 31:0 and bits 127:32 are
       ignored. An IPv6 address has its first bit in bit 127.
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
     - Ignored
   * - 295:280
     - ``dst_port``
     - Ignored
   * - 303:296
     - ``protocol``
     - Ignored
   * - 319:304
     - ``ingress_port``
     - Ignored
   * - 335:320
     - ``frame_len``
     - Frame length in bytes, 0 to 65,535
   * - 351:336
     - reserved
     - Ignored

Verdict
-------

Every accepted descriptor produces exactly one verdict, in acceptance order.
With ``i_m_axis_verdict_tready`` held high the verdict of a descriptor
accepted in cycle t is valid in cycle t + 11, for every descriptor.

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
     - not listed
     - pass
     - The prefix holds no live policer entry and its estimate did not reach
       the threshold
   * - 1
     - conforming
     - pass
     - The prefix is listed and the header conforms to its profile
   * - 2
     - exceeding
     - profile
     - The prefix is listed and the header exceeds its profile
   * - 3
     - detected
     - pass or profile
     - The header's estimate reached the threshold and its insert succeeded.
       The header is checked against its new entry: pass when it conforms,
       the detected-prefix profile's action when it does not
   * - 4
     - refused
     - pass
     - The header's estimate reached the threshold and its insert was refused

"Profile" is the exceed action (mark, drop or mirror) of the entry's profile
in the configuration bank that the header carries.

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
     - Policer way (0 for an overflow)
   * - 12:10
     - ``profile``
     - Profile of the entry (insert, release), or the detected-prefix profile
       (overflow)
   * - 13
     - ``static``
     - Static flag of the entry (0 for an overflow)
   * - 15:14
     - reserved
     - 0
   * - 23:16
     - ``set``
     - Policer set, zero-extended
   * - 95:24
     - ``key``
     - 72-bit prefix key (see Keys in the specification)
   * - 127:96
     - ``value``
     - Insert by a header and overflow: the header's estimate. Software
       insert: 0. Release: the removed entry's expiry in milliseconds.

.. list-table::
   :header-rows: 1

   * - Kind
     - Cause
     - Meaning
   * - insert
     - 0
     - Insert by a header whose estimate reached the threshold
   * - insert
     - 1
     - Insert by software
   * - release
     - 0
     - Expired entry removed by a scan op
   * - release
     - 1
     - Expired entry of the same key reused by an insert
   * - release
     - 2
     - Expired entry of another key replaced by an insert
   * - release
     - 3
     - Entry deleted by software
   * - overflow
     - 0
     - Insert refused because the set holds no free or expired way
   * - overflow
     - 1
     - Insert refused because the item was hashed under an older policer
       salt

The expiry of a new entry is not recorded. It is the insert's millisecond
time plus the hold time, which software knows. Records of one item leave in
the order release, then insert. The releases of one scan op leave in way
order.

Register map
------------

Registers are 32 bits wide at 4-byte aligned byte addresses. A write with
``wstrb`` other than ``4'hf``, a write to a read-only or unmapped address, a
write of a value outside a register's range, and a read of an unmapped
address return SLVERR and change nothing. An address with either of its two
low bits set is unmapped. A read that returns SLVERR returns zero data. Ranges
are checked on the whole 32-bit value. Bits outside the defined fields of
``MODE``, ``CTRL``, ``STICKY``, ``OP_CMD``, ``PROFILE_RATE``,
``PROFILE_ACTION``, ``DETECT_PROFILE`` and ``OP_KEY2`` are ignored on write
and read as zero. ``awprot`` and ``arprot`` are ignored. P is the number of
profiles (8, or 2 at the formal size) and C the counter width (32, or 16 at
the formal size).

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
     - 0x564F4C10
     - [31:8] block identifier 0x564F4C ("VOL" in ASCII), [7:4] major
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
     - [0] event record lost, [1] overdue sketch index seen, [2] time base
       step seen
   * - 0x00C
     - ``CTRL``
     - WO
     - 0
     - [0] commit the shadow configuration, [1] stage the window salt. Reads
       return 0.
   * - 0x010
     - ``MODE``
     - RW
     - 0x00402000
     - Shadow. [0] key direction (0 source, 1 destination), [1] metric (0
       packets, 1 bytes), [13:8] IPv4 prefix length 1 to 32, [22:16] IPv6
       prefix length 1 to 64. Other lengths are refused.
   * - 0x014
     - ``WINDOW_MS``
     - RW
     - 100
     - Shadow. Window length in milliseconds, 1 to 1,000
   * - 0x018
     - ``THRESHOLD``
     - RW
     - 1000 (24 at the formal size)
     - Shadow. Count per window at which a prefix is detected, 1 to
       2^C - 1, in packets or bytes by the metric
   * - 0x01C
     - ``HOLD_MS``
     - RW
     - 10000
     - Shadow. Hold time of a detected prefix in milliseconds, 1 to 2^31 - 1
   * - 0x020
     - ``SCAN_INTERVAL``
     - RW
     - 64
     - Shadow. Cycles between due scan ops, 4 to 2,048
   * - 0x024
     - ``DETECT_PROFILE``
     - RW
     - 0
     - Shadow. [2:0] profile given to detected prefixes, below P
   * - 0x040 + 16p
     - ``PROFILE_RATE`` p
     - RW
     - 0x00090800
     - Shadow, profile p below P. [11:0] mantissa M, 1 to 4,095, [20:16]
       exponent E, 0 to 31. The time per byte is M x 2^E / 65,536 ns. The
       reset value (M 2,048, E 9) is 16 ns per byte, 500 Mb/s.
   * - 0x044 + 16p
     - ``PROFILE_TOLERANCE`` p
     - RW
     - 1000000
     - Shadow. Burst tolerance in nanoseconds, 1 to 2^32 - 1
   * - 0x048 + 16p
     - ``PROFILE_ACTION`` p
     - RW
     - 2
     - Shadow. [1:0] exceed action (1 mark, 2 drop, 3 mirror; 0 is refused)
   * - 0x0C0
     - ``ACTIVE_MODE``
     - RO
     - 0x00402000
     - ``MODE`` of the active bank
   * - 0x0C4
     - ``ACTIVE_WINDOW_MS``
     - RO
     - 100
     - ``WINDOW_MS`` of the active bank
   * - 0x0C8
     - ``ACTIVE_THRESHOLD``
     - RO
     - as ``THRESHOLD``
     - ``THRESHOLD`` of the active bank
   * - 0x0CC
     - ``ACTIVE_HOLD_MS``
     - RO
     - 10000
     - ``HOLD_MS`` of the active bank
   * - 0x0D0
     - ``ACTIVE_SCAN_INTERVAL``
     - RO
     - 64
     - ``SCAN_INTERVAL`` of the active bank
   * - 0x0D4
     - ``ACTIVE_DETECT_PROFILE``
     - RO
     - 0
     - ``DETECT_PROFILE`` of the active bank
   * - 0x0E0
     - ``WSALT_LO``
     - RW
     - 0
     - Window salt to stage, bits 31:0
   * - 0x0E4
     - ``WSALT_HI``
     - RW
     - 0
     - Window salt to stage, bits 63:32
   * - 0x0E8
     - ``PSALT_LO``
     - RW
     - 0
     - Policer salt, bits 31:0. Refused while the policer holds a valid entry.
   * - 0x0EC
     - ``PSALT_HI``
     - RW
     - 0
     - Policer salt, bits 63:32. Refused likewise.
   * - 0x0F0
     - ``PSALT_GEN``
     - RO
     - 0
     - [3:0] policer salt generation
   * - 0x100
     - ``OP_KEY0``
     - RW
     - 0
     - Software op key, bits 31:0
   * - 0x104
     - ``OP_KEY1``
     - RW
     - 0
     - Software op key, bits 63:32
   * - 0x108
     - ``OP_KEY2``
     - RW
     - 0
     - [7:0] software op key, bits 71:64 (the tag)
   * - 0x10C
     - ``OP_ARG``
     - RW
     - 0
     - Hold time of a policer insert in milliseconds, 0 to 2^31 - 1. 0 takes
       ``HOLD_MS`` of the op's own bank.
   * - 0x110
     - ``OP_CMD``
     - RW
     - 0
     - [2:0] op code, [6:4] profile of an insert (below P), [8] static
       insert. A write starts the op. Refused while an op is busy, for codes
       0 and 5 to 7, and for a profile of P or more.
   * - 0x120
     - ``OP_STATUS``
     - RO
     - 0
     - [0] busy, [1] done, [6:4] result, [9:8] way, [23:16] set, [24] entry
       valid, [25] entry static, [30:28] entry profile
   * - 0x124
     - ``OP_RES_EXPIRY``
     - RO
     - 0
     - Expiry of the policer entry stored or found by the last op
   * - 0x128
     - ``OP_RES_TAT0``
     - RO
     - 0
     - TAT of the policer entry stored or found by the last op, bits 31:0
       (bits 7:0 are fractions of a nanosecond)
   * - 0x12C
     - ``OP_RES_TAT1``
     - RO
     - 0
     - TAT bits 63:32
   * - 0x130
     - ``OP_RES_TAT2``
     - RO
     - 0
     - [7:0] TAT bits 71:64
   * - 0x134 to 0x140
     - ``OP_RES_COUNT0`` to ``OP_RES_COUNT3``
     - RO
     - 0
     - Sketch counters of rows 0 to 3 found by a sketch read
   * - 0x144
     - ``OP_RES_ESTIMATE``
     - RO
     - 0
     - Estimate found by a sketch read, the least of the four counters
   * - 0x200
     - ``CNT_HEADERS``
     - RO
     - 0
     - Descriptors accepted
   * - 0x204
     - ``CNT_CONFORM``
     - RO
     - 0
     - Verdicts with reason conforming, or detected with action pass
   * - 0x208
     - ``CNT_EXCEED``
     - RO
     - 0
     - Verdicts with reason exceeding, or detected with an action other
       than pass
   * - 0x20C
     - ``CNT_INSERT``
     - RO
     - 0
     - Insert records produced
   * - 0x210
     - ``CNT_RELEASE``
     - RO
     - 0
     - Release records produced
   * - 0x214
     - ``CNT_REFUSE``
     - RO
     - 0
     - Refused inserts, by headers and by software
   * - 0x218
     - ``CNT_EVT_LOSS``
     - RO
     - 0
     - Records dropped because the event FIFO was full
   * - 0x21C
     - ``CNT_SCAN_WAIT``
     - RO
     - 0
     - Cycles in which a due scan op waited
   * - 0x220
     - ``CNT_TIME_STEP``
     - RO
     - 0
     - Steps of the time base
   * - 0x224
     - ``POL_OCCUPANCY``
     - RO
     - 0
     - Valid policer entries
   * - 0x228
     - ``MS_NOW``
     - RO
     - 0
     - Millisecond clock
   * - 0x22C
     - ``EPOCH``
     - RO
     - 0
     - [15:0] window epoch

Counters are 32 bits and wrap. Op codes are 1 policer insert, 2 policer
delete, 3 policer read and 4 sketch read. Op results are 0 done, 1 not found,
2 updated, 3 full and 4 stale salt generation. ``OP_STATUS.done`` is set when
an op completes and cleared by the next accepted ``OP_CMD`` write, which
changes no other result field. The result fields keep their values until the
next op completes. ``OP_CMD`` reads back the last accepted command. Every
accepted write of ``PSALT_LO`` or ``PSALT_HI`` advances the generation by
one. A ``CTRL`` write refused because a commit is pending also drops its
window salt bit. The C header ``sw/shm_vol_regs.h`` carries the same map.

Register timing
---------------

The register slave is the scan detector's, with the same timing. It takes a
write when ``awvalid`` and ``wvalid`` are both high and ``bvalid`` is low, so
``awready`` and ``wready`` rise together. The write takes effect at the end of
that cycle and ``bvalid`` rises in the next cycle. The next write is therefore
taken in the cycle after the B handshake at the earliest. A read is taken when
``arvalid`` is high and ``rvalid`` is low, and the next read in the cycle
after the R handshake at the earliest. The R beat of a read whose AR handshake
is in cycle a carries the registers as they are in cycle a, and ``rvalid``
rises in cycle a + 1. The value is held while ``rready`` is low. A read taken
in the cycle of a write to the same register returns the old value.

A field that changes at the end of cycle c holds the new value in cycle c + 1,
so a read whose AR handshake is in cycle c + 1 or later returns it. In the
table, t is the cycle in which an item is accepted or injected (S0), and N is
the number of sketch indexes (4,096 at the full size).

.. list-table::
   :header-rows: 1

   * - Field
     - Event
     - First read with the new value
   * - ``CNT_HEADERS``
     - Descriptor accepted in cycle t
     - t + 1
   * - ``CNT_CONFORM``, ``CNT_EXCEED``
     - Verdict of a header accepted in cycle t, formed at S10
     - t + 11
   * - ``CNT_INSERT``, ``CNT_RELEASE``
     - Record produced by an item of cycle t, counted at S9
     - t + 10
   * - ``CNT_REFUSE``
     - Insert refused at S8 by an item of cycle t, counted at S9
     - t + 10
   * - ``CNT_EVT_LOSS``, ``STICKY[0]``
     - Record of an item of cycle t dropped at the FIFO entry at the end of
       cycle t + 9
     - t + 10
   * - ``POL_OCCUPANCY``
     - Entry stored or cleared by a decision at S8 of an item of cycle t
     - t + 9
   * - ``OP_STATUS`` result and entry fields, ``OP_RES_*``
     - Software op injected in cycle t, result at S9
     - t + 10
   * - ``OP_STATUS[0]``, ``STATUS[3]`` set, ``OP_STATUS[1]`` clear,
       ``OP_CMD``
     - ``OP_CMD`` write taken in cycle w
     - w + 1
   * - ``OP_STATUS[0]``, ``STATUS[3]`` clear, ``OP_STATUS[1]`` set
     - Software op injected in cycle t
     - t + 10
   * - ``CNT_SCAN_WAIT``
     - Cycle c in which due scan ops wait and none is injected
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
   * - ``STATUS[1]`` set, ``STATUS[2]`` set
     - ``CTRL`` write taken in cycle w
     - w + 1
   * - ``STATUS[1]`` clear, ``STATUS[4]``, ``ACTIVE_*``
     - Commit applied at the end of cycle p
     - p + 1
   * - ``STATUS[2]`` clear
     - Window end in cycle e that applies the staged salt
     - e + 1
   * - ``PSALT_GEN``
     - ``PSALT_LO`` or ``PSALT_HI`` write taken in cycle w
     - w + 1

Descriptor flow control
-----------------------

``o_s_axis_desc_tready`` in cycle c is high when initialization is done, the
hold flag is clear, and the verdict FIFO count plus the number of descriptors
accepted in cycles c - 11 to c - 1 is below 16.

The hold flag is set at the end of every cycle in which
``o_m_axis_verdict_tvalid`` is high and ``i_m_axis_verdict_tready`` is low. It
is cleared at the end of a cycle in which it is set, no new stall occurs and
the verdict FIFO is empty. With ``i_m_axis_verdict_tready`` held high the
FIFO stays empty and ``o_s_axis_desc_tready`` stays high once initialization
is done.

The verdict of the descriptor accepted in cycle t is ready for output in cycle
t + 11. It is driven on ``m_axis_verdict`` directly when the verdict FIFO is
empty and is pushed into the 16-entry FIFO at the end of that cycle when the
FIFO is not empty or the port is not ready. The FIFO head is on the port
whenever the FIFO holds a verdict.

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
   * - Policer salt write
     - SLVERR while ``POL_OCCUPANCY`` is not zero, and in a cycle in which the
       S8 decision of an item stores an entry. Otherwise taken, and the
       generation advances. An insert by an item accepted before the write is
       refused with an overflow record (header) or result stale (software).
   * - ``STICKY`` clear in the cycle a flag is set
     - The flag stays set.
   * - Register access during initialization
     - Every register works from the first cycle after reset. An ``OP_CMD``
       is taken and its op waits until initialization is done.
   * - Reset
     - See Reset in the specification. No port takes a transfer while
       ``i_rst_n`` is low.

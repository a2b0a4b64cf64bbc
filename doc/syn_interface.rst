SYN-cookie proxy interface
==========================

The SYN-cookie proxy (``shm_syn_top``) has one clock (``i_clk``) and one
synchronous active-low reset (``i_rst_n``). Every input is sampled on the
rising edge of ``i_clk`` and every output is driven from it. A transfer on an
AXI4-Stream or AXI4-Lite channel happens in a cycle in which both valid and
ready are high. The port names follow the scan detector's, with wider
descriptor, verdict and event streams.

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
     - 448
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
     - 96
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
     - 512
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

Bits 351:0 are the scan detector's descriptor with the frame length of the
meter. Bits 447:352 carry the TCP fields that the parser extracts.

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
     - TCP source port
   * - 295:280
     - ``dst_port``
     - TCP destination port
   * - 303:296
     - ``protocol``
     - IP protocol; 6 is TCP
   * - 319:304
     - ``ingress_port``
     - Ingress port. Ports 0 to 255 have a class bit, higher ports are
       outside.
   * - 335:320
     - ``frame_len``
     - Ignored
   * - 351:336
     - reserved
     - Ignored
   * - 383:352
     - ``seq``
     - TCP sequence number
   * - 415:384
     - ``ack``
     - TCP acknowledgement number
   * - 423:416
     - ``flags``
     - TCP flags: bit 0 FIN, 1 SYN, 2 RST, 3 PSH, 4 ACK, 5 URG, 6 ECE, 7 CWR
   * - 439:424
     - ``mss``
     - MSS option value, valid when ``mss_present`` is set
   * - 443:440
     - ``wscale``
     - Window scale shift, valid when ``wscale_present`` is set. A shift
       above 14 is taken as 14.
   * - 444
     - ``tcp_present``
     - The frame carries a TCP header (clear for non-first fragments)
   * - 445
     - ``mss_present``
     - The SYN carries an MSS option
   * - 446
     - ``wscale_present``
     - The SYN carries a window scale option
   * - 447
     - ``sack_ok``
     - The SYN carries SACK permitted

Verdict
-------

Every accepted descriptor produces exactly one verdict, in acceptance order.
With ``i_m_axis_verdict_tready`` held high the verdict of a descriptor
accepted in cycle t is valid in cycle t + 23, for every descriptor.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:0
     - ``value``
     - Cookie, offset or reset sequence number (see the specification's
       verdict values)
   * - 47:32
     - ``mss``
     - MSS the editor writes (SYNACK and OPEN), otherwise 0
   * - 51:48
     - ``wscale``
     - Window scale the editor writes (SYNACK and OPEN, 15 for none),
       otherwise 0
   * - 52
     - ``sack_ok``
     - SACK permitted the editor writes (SYNACK and OPEN), otherwise 0
   * - 53
     - ``outbound``
     - 1 for an outbound header, 0 for inbound and unprotected ones
   * - 55:54
     - reserved
     - 0
   * - 58:56
     - ``action``
     - See the action table
   * - 63:59
     - ``reason``
     - See the reason table
   * - 66:64
     - ``row``
     - Header row: 0 inbound SYN, 1 inbound ACK-bearing, 2 inbound RST, 3
       inbound other, 4 outbound SYN-ACK, 5 outbound RST, 6 outbound other,
       7 unprotected or spoofed
   * - 69:67
     - ``column``
     - State the header found: 0 no live entry, 1 OPENING, 2 OPEN, 3
       PASSTHRU, 4 CLOSING, 7 unprotected or spoofed
   * - 73:70
     - ``service``
     - Matched service, 0 for unprotected headers. A spoofed header gives
       the lowest service that its source matched.
   * - 79:74
     - reserved
     - 0
   * - 95:80
     - ``seq``
     - Number of descriptors accepted before this one since reset, modulo
       65,536

.. list-table::
   :header-rows: 1

   * - Action
     - Name
     - What the editor does
   * - 0
     - PASS
     - Forwards the packet unchanged
   * - 1
     - DROP
     - Discards the packet
   * - 2
     - SYNACK
     - Answers the client's SYN with a SYN-ACK: sequence number ``value``,
       acknowledgement the SYN's sequence number plus one, the verdict's MSS,
       window scale and SACK permitted options. The SYN is discarded.
   * - 3
     - OPEN
     - Turns the client's ACK into a SYN to the server with the client's
       initial sequence number (the ACK's sequence number minus one) and the
       verdict's options. ``value`` is the cookie. The ACK and any data on it
       are consumed.
   * - 4
     - ESTABLISH
     - Turns the server's SYN-ACK into an ACK to the server (acknowledging
       its sequence number plus one), and sends the client a window update
       translated with offset ``value``
   * - 5
     - FORWARD
     - Forwards the packet translated by offset ``value``: an inbound
       header's acknowledgement number and SACK blocks get plus ``value``,
       an outbound header's sequence number gets minus ``value``, with the
       checksum updated
   * - 6
     - RESET
     - Sends the server's RST to the client with sequence number ``value``

.. list-table::
   :header-rows: 1

   * - Reason
     - Name
     - Action
   * - 0
     - unprotected
     - PASS
   * - 1
     - spoofed
     - DROP
   * - 2
     - untracked
     - PASS
   * - 3
     - cookie sent
     - SYNACK
   * - 4
     - cookie valid
     - OPEN
   * - 5
     - table full
     - DROP
   * - 6
     - bad cookie
     - DROP
   * - 7
     - grace pass
     - PASS
   * - 8
     - no flow
     - DROP
   * - 9
     - invalid
     - DROP
   * - 10
     - opening
     - DROP
   * - 11
     - open again
     - OPEN
   * - 12
     - SYN on opening
     - SYNACK
   * - 13
     - client reset
     - DROP
   * - 14
     - established
     - ESTABLISH
   * - 15
     - establish again
     - ESTABLISH
   * - 16
     - server reset
     - RESET
   * - 17
     - learned
     - PASS
   * - 18
     - learn refused
     - PASS
   * - 19
     - tracked
     - FORWARD or PASS
   * - 20
     - SYN on tracked
     - FORWARD or PASS
   * - 21
     - reused
     - OPEN
   * - 22
     - SYN on closing
     - SYNACK

Event records
-------------

Each record is one 512-bit beat.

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
   * - 11:8
     - ``subtable``
     - Sub-table, zero-extended (0 for an overflow)
   * - 15:12
     - ``way``
     - Way, zero-extended (0 for an overflow)
   * - 31:16
     - ``set``
     - Set, zero-extended (0 for an overflow)
   * - 39:32
     - ``state``
     - [1:0] phase (0 OPENING, 1 OPEN, 2 CLOSING), [2] valid, [3] inbound
       FIN, [4] outbound FIN, [5] learned, [6] IPv4 flow (insert and
       overflow only), [7] 0. Insert: the new entry. Release: the removed
       entry. Overflow: 0 but for bit 6.
   * - 63:40
     - reserved
     - 0
   * - 95:64
     - ``ms``
     - Millisecond time of the item
   * - 159:96
     - ``fp``
     - Fingerprint of the entry, zero-extended (0 for an overflow)
   * - 191:160
     - ``value``
     - Value of the new entry (insert) or the removed entry (release). For
       an overflow, the value the refused entry would have held: the cookie
       of a header, 0 for a learning header, the offset of a software insert
   * - 223:192
     - ``expiry``
     - Expiry of the new entry (insert) or the removed entry (release), 0
       for an overflow
   * - 239:224
     - ``client_port``
     - Insert and overflow: the flow's client port. Release: 0
   * - 255:240
     - ``server_port``
     - Insert and overflow: the server port. Release: 0
   * - 383:256
     - ``client_addr``
     - Insert and overflow: the client address (IPv4-mapped for IPv4).
       Release: 0
   * - 511:384
     - ``server_addr``
     - Insert and overflow: the server address. Release: 0

.. list-table::
   :header-rows: 1

   * - Kind
     - Cause
     - Meaning
   * - insert
     - 0
     - Insert by a valid cookie
   * - insert
     - 1
     - Insert by learning
   * - insert
     - 2
     - Insert by software
   * - release
     - 0
     - Idle expiry of an OPEN or PASSTHRU entry, by a scan op
   * - release
     - 1
     - Handshake expiry of an OPENING entry, by a scan op
   * - release
     - 2
     - Expiry of a CLOSING entry, by a scan op
   * - release
     - 3
     - Client reset of an OPENING entry
   * - release
     - 4
     - Server reset of an OPENING entry
   * - release
     - 5
     - The flow's own expired or CLOSING way reused by its insert
   * - release
     - 6
     - An expired way of another flow replaced by an insert
   * - release
     - 7
     - Deleted by software
   * - release
     - 8
     - Released by a clear pass
   * - overflow
     - 0
     - Insert refused because all four candidate sets are full

Records of one item leave in the order release, then insert. The releases
of one scan op leave in way order. While the collector keeps up, every
insert record has exactly one later release record of the same sub-table,
set and way.

Descriptor flow control
-----------------------

``o_s_axis_desc_tready`` in cycle c is high when all of the following hold:

* initialization is done, which is from cycle N + 21 after reset (N is the
  number of sets, 1,024 at the full size),
* the hold flag is clear,
* the verdict FIFO count plus the number of descriptors accepted in cycles
  c - 23 to c - 1 is below 32.

The hold flag is set at the end of every cycle in which
``o_m_axis_verdict_tvalid`` is high and ``i_m_axis_verdict_tready`` is low. It
is cleared at the end of a cycle in which it is set, no new stall occurs and
the verdict FIFO is empty. With ``i_m_axis_verdict_tready`` held high the FIFO
stays empty and ``o_s_axis_desc_tready`` stays high once initialization is
done.

The verdict of the descriptor accepted in cycle t is ready for output in cycle
t + 23. It is driven on ``m_axis_verdict`` directly when the verdict FIFO is
empty, and is pushed into the FIFO at the end of that cycle when the FIFO is
not empty or the port is not ready. The FIFO head is on the port whenever the
FIFO holds a verdict.

Event flow control
------------------

The records of an item accepted or injected in cycle t enter the 64-entry
event FIFO at the end of cycle t + 21, in record order, as far as free
entries allow. Free entries are counted at the start of the cycle, so a
record leaving in the same cycle does not make room. A record that does not
fit is dropped, counted in ``CNT_EVT_LOSS``, and sets ``STICKY[0]``.
``o_m_axis_event_tvalid`` is high whenever the FIFO holds a record. The
collector's backpressure never reaches the descriptor input. It delays scan
ops and software ops through the event room rule of the specification.

Register map
------------

Registers are 32 bits wide at 4-byte aligned byte addresses. A write with
``wstrb`` other than ``4'hf``, a write to a read-only or unmapped address, a
write of a value outside a register's range, and a read of an unmapped
address return SLVERR and change nothing. A read that returns SLVERR returns
zero data. Bits outside the defined fields are ignored on write and read as
zero. ``awprot`` and ``arprot`` are ignored. Shadow registers take effect at
the next commit. C is the counter width (32, or 16 at the formal size).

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
     - 0x53594E10
     - [31:8] block identifier 0x53594E ("SYN" in ASCII), [7:4] major
       version, [3:0] minor version. The version is 1.0.
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - [0] initialization done, [1] commit pending, [2] software op busy,
       [3] active bank, [4] grace period running, [5] clear running
   * - 0x008
     - ``STICKY``
     - W1C
     - 0
     - [0] event record lost, [1] time base step seen, [2] key commit
       refused
   * - 0x00C
     - ``CTRL``
     - WO
     - 0
     - [0] commit the shadow configuration, [1] commit the shadow key, [2]
       request a clear. Reads return 0.
   * - 0x010
     - ``HANDSHAKE_MS``
     - RW
     - 5000
     - Shadow. OPENING timeout in milliseconds, 1 to 2^31 - 1
   * - 0x014
     - ``IDLE_MS``
     - RW
     - 300000
     - Shadow. OPEN and PASSTHRU timeout, 1 to 2^31 - 1
   * - 0x018
     - ``CLOSE_MS``
     - RW
     - 10000
     - Shadow. CLOSING timeout, 1 to 2^31 - 1
   * - 0x01C
     - ``GRACE_MS``
     - RW
     - 10000
     - Shadow. Grace period, 0 to 2^31 - 1
   * - 0x020
     - ``SLOT_SEC``
     - RW
     - 8
     - Shadow. Slot length in seconds, 1 to 64
   * - 0x024
     - ``SCAN_INTERVAL``
     - RW
     - 64
     - Shadow. Cycles between due scan ops, 4 to 2,048
   * - 0x030 to 0x03C
     - ``KEY0`` to ``KEY3``
     - WO
     - 0
     - Shadow SipHash key, bits 31:0 to 127:96. Reads return 0.
   * - 0x040 + 4i
     - ``MSS_TABLE`` i
     - RW
     - 536, 1220, 1300, 1360, 1400, 1440, 1452, 1460
     - Shadow, i below 8. [15:0] MSS of cookie index i
   * - 0x060 + 4j
     - ``PORT_CLASS`` j
     - RW
     - 0
     - Shadow, j below 8. Bit b is the class of ingress port 32j + b (1
       inside, 0 outside)
   * - 0x100 + 32s
     - ``SVC_CTRL`` s
     - RW
     - 0
     - Shadow, service s below 16. [0] enable, [2:1] mode (0 bypass, 1
       learn, 2 protect; 3 is refused), [3] IPv4, [15:8] prefix length (0
       to 32 for IPv4, 0 to 128 for IPv6; longer is refused)
   * - 0x104 + 32s
     - ``SVC_PORTS`` s
     - RW
     - 0
     - Shadow. [15:0] lowest server port, [31:16] highest server port. A
       range whose low end is above its high end matches no port.
   * - 0x108 + 32s
     - ``SVC_ADVERTISE`` s
     - RW
     - 0x000005B4
     - Shadow. [15:0] MSS and [19:16] window scale (0 to 14) of the
       proxy's SYN-ACK
   * - 0x110 + 32s to 0x11C + 32s
     - ``SVC_PREFIX0`` s to ``SVC_PREFIX3`` s
     - RW
     - 0
     - Shadow. Server prefix bits 31:0 to 127:96 (an IPv4 prefix in bits
       31:0)
   * - 0x300 to 0x30C
     - ``OP_CLIENT0`` to ``OP_CLIENT3``
     - RW
     - 0
     - Software op client address, bits 31:0 to 127:96
   * - 0x310 to 0x31C
     - ``OP_SERVER0`` to ``OP_SERVER3``
     - RW
     - 0
     - Software op server address
   * - 0x320
     - ``OP_PORTS``
     - RW
     - 0
     - [15:0] client port, [31:16] server port
   * - 0x324
     - ``OP_VALUE``
     - RW
     - 0
     - Offset of a proxied insert
   * - 0x328
     - ``OP_CMD``
     - RW
     - 0
     - [2:0] op code (1 insert, 2 delete, 3 read), [4] learned insert, [5]
       IPv4 flow. A write starts the op. Refused while an op is busy and for
       codes 0 and 4 to 7.
   * - 0x330
     - ``OP_STATUS``
     - RO
     - 0
     - [0] busy, [1] done, [6:4] result (0 done, 1 not found, 2 updated, 3
       full), [9:8] sub-table, [11:10] way, [25:16] set, [26] entry valid,
       [27] learned, [29:28] phase, [30] inbound FIN, [31] outbound FIN
   * - 0x334
     - ``OP_RES_VALUE``
     - RO
     - 0
     - Value of the entry that the last op stored or found
   * - 0x338
     - ``OP_RES_EXPIRY``
     - RO
     - 0
     - Expiry of the entry that the last op stored or found
   * - 0x400
     - ``CNT_HEADERS``
     - RO
     - 0
     - Descriptors accepted
   * - 0x404
     - ``CNT_COOKIES_SENT``
     - RO
     - 0
     - Verdicts with action SYNACK
   * - 0x408
     - ``CNT_COOKIES_VALID``
     - RO
     - 0
     - Cookie checks that passed (verdicts with reason cookie valid, open
       again or reused, and refused inserts of a valid cookie)
   * - 0x40C
     - ``CNT_COOKIES_FAILED``
     - RO
     - 0
     - Cookie checks that failed (reasons bad cookie and grace pass, and
       reason opening on an inbound ACK-bearing header in protect mode)
   * - 0x410
     - ``CNT_REFUSED``
     - RO
     - 0
     - Inserts refused for lack of a way, by headers and software
   * - 0x414
     - ``CNT_OPENED``
     - RO
     - 0
     - Verdicts with action OPEN
   * - 0x418
     - ``CNT_ESTABLISHED``
     - RO
     - 0
     - Verdicts with reason established
   * - 0x41C
     - ``CNT_LEARNED``
     - RO
     - 0
     - Inserts by learning
   * - 0x420
     - ``CNT_EVT_LOSS``
     - RO
     - 0
     - Records dropped because the event FIFO was full
   * - 0x424
     - ``CNT_TIME_STEP``
     - RO
     - 0
     - Steps of the time base
   * - 0x428
     - ``CNT_SCAN_WAIT``
     - RO
     - 0
     - Cycles in which a due scan op waited
   * - 0x42C
     - ``OCCUPANCY``
     - RO
     - 0
     - Valid flow entries
   * - 0x430
     - ``MS_NOW``
     - RO
     - 0
     - Millisecond clock
   * - 0x434
     - ``SLOT_NOW``
     - RO
     - 0
     - Slot number
   * - 0x440 + 4c
     - ``CNT_RELEASE`` c
     - RO
     - 0
     - Release records of cause c, c below 9
   * - 0x480 to 0x498
     - ``CNT_DROP_SPOOFED``, ``CNT_DROP_TABLE_FULL``,
       ``CNT_DROP_BAD_COOKIE``, ``CNT_DROP_NO_FLOW``, ``CNT_DROP_INVALID``,
       ``CNT_DROP_OPENING``, ``CNT_DROP_CLIENT_RESET``
     - RO
     - 0
     - DROP verdicts by reason

Counters are C bits wide and wrap. ``OP_STATUS.done`` is set when an op
completes and cleared by the next accepted ``OP_CMD`` write. The result
fields keep their values until the next op completes. An insert that is done
or updated reports the sub-table, set, way and the entry as stored, and a
full insert reads as zero in every field but the result. A commit write
(``CTRL[0]``) while a commit is pending is refused. The C header
``sw/shm_syn_regs.h`` carries the same map.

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
table, t is the cycle in which an item is accepted or injected (S0). Counters
and results are taken from the item at S21, after its commit at S20.

.. list-table::
   :header-rows: 1

   * - Field
     - Event
     - First read with the new value
   * - ``CNT_HEADERS``
     - Descriptor accepted in cycle t
     - t + 1
   * - ``CNT_COOKIES_SENT``, ``CNT_COOKIES_VALID``, ``CNT_COOKIES_FAILED``,
       ``CNT_OPENED``, ``CNT_ESTABLISHED``, ``CNT_DROP_*``
     - Verdict of a header accepted in cycle t
     - t + 22
   * - ``CNT_REFUSED``, ``CNT_LEARNED``, ``CNT_RELEASE`` c
     - Refused insert or record of an item of cycle t
     - t + 22
   * - ``OCCUPANCY``
     - Entry made valid or invalid by an item of cycle t
     - t + 22
   * - ``CNT_EVT_LOSS``, ``STICKY[0]``
     - Record of an item of cycle t dropped at the FIFO entry at the end of
       cycle t + 21
     - t + 22
   * - ``OP_STATUS`` result and entry fields, ``OP_RES_*``
     - Software op injected in cycle t
     - t + 22
   * - ``OP_STATUS[0]``, ``STATUS[2]`` set, ``OP_STATUS[1]`` clear,
       ``OP_CMD``
     - ``OP_CMD`` write taken in cycle w
     - w + 1
   * - ``OP_STATUS[0]``, ``STATUS[2]`` clear, ``OP_STATUS[1]`` set
     - Software op injected in cycle t
     - t + 22
   * - ``CNT_SCAN_WAIT``
     - Cycle c in which due scan ops wait and none is injected
     - c + 1
   * - ``CNT_TIME_STEP``, ``STICKY[1]``
     - Cycle c in which ``i_time_ns`` has stepped against cycle c - 1
     - c + 1
   * - ``STICKY[2]``
     - Refused key commit, ``CTRL`` write taken in cycle w
     - w + 1
   * - ``STICKY`` clear
     - ``STICKY`` write taken in cycle w, for a flag not set again in cycle w
     - w + 1
   * - ``MS_NOW``
     - Millisecond tick in cycle c
     - c + 1
   * - ``SLOT_NOW``
     - Slot advance in cycle c
     - c + 1
   * - ``STATUS[0]``
     - Initialization done
     - The first cycle in which the input can be open
   * - ``STATUS[1]`` set
     - ``CTRL`` write with bit 0 taken in cycle w
     - w + 1
   * - ``STATUS[1]`` clear, ``STATUS[3]``
     - Commit applied at the end of cycle p
     - p + 1
   * - ``STATUS[4]`` set
     - Commit that starts the grace period, applied at the end of cycle p
     - p + 1
   * - ``STATUS[5]`` set
     - ``CTRL`` write with bit 2 taken in cycle w
     - w + 1

A configuration commit taken in cycle w is applied at the end of the first
cycle p after w in which no item of the bank that is not active is in
flight. An item is in flight from its S1 to its S21. Every item accepted or
injected in cycle p + 1 or later sees the new bank, and every earlier item
the old one. A grace period started by the commit runs from cycle p + 1.

A key commit (``CTRL[1]``) is decided in the cycle w in which its write is
taken. It is accepted when, in cycle w, every enabled service of the active
bank is in bypass mode, ``OCCUPANCY`` reads zero, no configuration commit is
pending, no software op is busy and no item of the bank that is not active
is in flight. The new key is used by every item accepted or injected in
cycle w + 1 or later. Items still in flight can then only be lookups of
bypass services in an empty table, whose outcome the key does not change.
Otherwise the key is kept and ``STICKY[2]`` is set. The write response is
OKAY in both cases.

A clear request (``CTRL[2]``) taken in cycle w reaches the scanner in cycle
w + 1, and ``STATUS[5]`` reads 1 from cycle w + 1 until the clear pass ends.

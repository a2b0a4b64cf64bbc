Shamisen-SCD hashes
===================

Every hash in Shamisen-SCD is the parity of a systematic cyclic encoder. The
salted input is treated as a message polynomial, and the hash is its
remainder after division by a degree-32 generator. In hardware each remainder
is a one-cycle XOR network, the unrolled form of the encoder's shift register.
The key and the counted field are formed by ``shm_key`` at S1, and the four
salted remainders are taken by ``shm_hash`` at S2. Both units are
combinational, and the stage registers are held in ``shm_top``.

Notation
--------

Bit i of a vector is the coefficient of x^i. For a degree-32 generator P and
an n-bit vector v, R_P(v) is the 32-bit remainder of v(x)·x^32 modulo P(x).
The n-bit left rotation of v by r places is written rotl_n(v, r). Widths and
sizes are those of ``shm_pkg`` for the configuration in use (``SK_SET_W``,
``BL_SET_W``, ``BL_SETS`` and ``BM_IDX_W``).

Key
---

The 64-bit key is chosen from the descriptor's source address by the header's
own IPv4 flag and the key mode of the item's configuration bank.

.. list-table::
   :header-rows: 1

   * - Family
     - Mode
     - Key
   * - IPv4
     - /32 (``v4_prefix24`` = 0)
     - {``KEY_TAG_V4_32``, 16'h0, src[31:0]}
   * - IPv4
     - /24 (``v4_prefix24`` = 1)
     - {``KEY_TAG_V4_24``, 24'h0, src[31:8]}
   * - IPv6
     - /64 (``v6_fold128`` = 0)
     - src[127:64]
   * - IPv6
     - /128 fold (``v6_fold128`` = 1)
     - {R_P5(src[127:0]), R_P6(src[127:0])}

The IPv4 tags (16'h0001 and 16'h0002) lie in the reserved ::/8 range, so an
IPv4 key never equals the key of an IPv6 /64 prefix in use. The fold is not
salted, because a blacklist entry must keep its key across windows.

The other key of a header is the key of the same family under the other mode
of that family, as given by the same table: the /24 key in /32 mode, the /32
key in /24 mode, the fold in /64 mode and the /64 key in fold mode. Its
blacklist set is computed like the key's, with the blacklist salt.

Counted field
-------------

The counted field is 144 bits. Its address part A is dst[127:0] for IPv6 and
{96'h0, dst[31:0]} for IPv4, and p is the destination port.

.. list-table::
   :header-rows: 1

   * - Field mode
     - Field
     - Counted
   * - ``FIELD_ADDR`` (0)
     - {A, 16'h0}
     - always
   * - ``FIELD_PORT`` (1)
     - {128'h0, p}
     - only when the protocol carries ports
   * - ``FIELD_PAIR`` (2)
     - {A, p}
     - only when the protocol carries ports

The protocols that carry ports are TCP (6), UDP (17), SCTP (132) and UDP-Lite
(136). The registers refuse field mode 3, and ``shm_key`` treats it as
``FIELD_ADDR`` should it ever arrive.

Salted remainders
-----------------

W is the 64-bit window salt of the item's epoch and B is the 64-bit blacklist
salt. The salt is rotated into the input before it is XORed in, because the
remainder is linear and a plain XOR would only move colliding pairs together
to another slot. The rotation is chosen by salt bits from the tables of
permitted rotations below.

.. list-table::
   :header-rows: 1

   * - Result
     - Definition
   * - salted key sk
     - rotl_64(key, KEY_ROT[W[3:0]]) ^ W
   * - sketch set
     - R_P1(sk)[SK_SET_W-1:0]
   * - fingerprint
     - R_P2(sk)
   * - salted field sf
     - rotl_144(field, FIELD_ROT[W[7:4]]) ^ {80'h0, W}
   * - bit hash h
     - R_P3(sf)
   * - bitmap bit
     - h[BM_IDX_W-1:0]
   * - admission
     - 1 when h[2:0] ^ R_P2(sk)[31:29] is 3'b000
   * - blacklist key sb
     - rotl_64(key, KEY_ROT[B[3:0]]) ^ B
   * - blacklist set
     - R_P4(sb)[BL_SET_W-1:0], forced to 0 when ``BL_SETS`` is 1

These results are the fields ``sk_set``, ``fp``, ``bit_index``, ``admit`` and
``bl_set`` of ``shm_pkg::hash_t``.

Generator polynomials
---------------------

The polynomials are written with the x^32 term included. ``shm_hash_pkg``
holds the low 32 bits.

.. list-table::
   :header-rows: 1

   * - Generator
     - Use
     - Constant
     - P(x)
   * - P1
     - sketch set
     - ``POLY_SK_SET``
     - 0x1_06CE_AB81
   * - P2
     - fingerprint
     - ``POLY_FP``
     - 0x1_A58A_9049
   * - P3
     - bitmap bit and admission
     - ``POLY_BM_BIT``
     - 0x1_AD4A_8133
   * - P4
     - blacklist set
     - ``POLY_BL_SET``
     - 0x1_5EC6_0385
   * - P5
     - IPv6 fold, upper half
     - ``POLY_FOLD_UPPER``
     - 0x1_4014_1E0D
   * - P6
     - IPv6 fold, lower half
     - ``POLY_FOLD_LOWER``
     - 0x1_DDEC_B92B

Every generator is irreducible over GF(2), and no two are equal.

Rotation tables
---------------

.. list-table::
   :header-rows: 1

   * - Index
     - ``KEY_ROT``
     - ``FIELD_ROT``
   * - 0
     - 0
     - 3
   * - 1
     - 7
     - 19
   * - 2
     - 8
     - 31
   * - 3
     - 9
     - 46
   * - 4
     - 22
     - 47
   * - 5
     - 25
     - 48
   * - 6
     - 26
     - 62
   * - 7
     - 31
     - 63
   * - 8
     - 44
     - 64
   * - 9
     - 45
     - 65
   * - 10
     - 46
     - 74
   * - 11
     - 49
     - 79
   * - 12
     - 56
     - 80
   * - 13
     - 58
     - 81
   * - 14
     - 60
     - 88
   * - 15
     - 61
     - 97

A rotation is permitted only when it keeps a sweep of consecutive low input
bits spread over every index bit. With a free rotation, the low destination
bits of a sequential sweep can land where the low bits of the remainder never
see them, and such a scan then sets one bitmap bit forever. The test is the
invertibility over GF(2) of the map from the low k input bits to the low k
remainder bits, in each of the full, layout and formal configurations:

.. list-table::
   :header-rows: 1

   * - Table
     - Input bits
     - Remainder
     - k
   * - ``KEY_ROT``
     - key[k-1:0]
     - R_P1
     - 13, 11, 2 (``SK_SET_W``)
   * - ``KEY_ROT``
     - key[k-1:0]
     - R_P4
     - 10, 8 (``BL_SET_W``, where ``BL_SETS`` > 1)
   * - ``FIELD_ROT``
     - field[16+k-1:16] (address)
     - R_P3
     - 7, 10, 4, 7 (``BM_IDX_W`` and ``BM_IDX_W`` + 3)
   * - ``FIELD_ROT``
     - field[k-1:0] (port)
     - R_P3
     - as for the address

Of the 64 key rotations 17 pass, and of the 144 field rotations 27 pass. Each
table holds the first 16 in increasing order.

Selection
---------

The constants are produced by ``scripts/gen_hash_pkg.py``, which writes
``rtl/shm_hash_pkg.sv``. It reads the three size configurations from
``shm_pkg``. Candidates are drawn from NumPy's ``default_rng(333)``. Candidate
number n takes the n-th draw m of ``integers(0, 2**31)`` and is
x^32 + 2m + 1 in integer form. The roles are filled in this order, each
searching onward from the candidate after the previous choice:

#. P1 is the first irreducible candidate with at least 20 key rotations that
   pass its own three tests (candidate 625).
#. P4 is the next irreducible candidate with at least 16 key rotations that
   pass the tests of both P1 and P4 (candidate 352,330).
#. P3 is the next irreducible candidate with at least 16 passing field
   rotations (candidate 767,258).
#. P2, P5 and P6 are the next three irreducible candidates (767,277 to
   767,279).

The script confirms with galois that every generator is irreducible. It
repeats the invertibility tests with galois matrices for every rotation up to
the last one in each table, and checks that exactly the listed rotations pass.
It stops with an error if a test disagrees, fewer than 16 rotations pass or
the sweep or admission checks below fail. The search takes about two minutes.

Sweep check
-----------

The script also computes, at full size, the bitmap bits set by a sweep of the
128 IPv4 destinations 10.0.0.0 to 10.0.0.127 in address mode, with W[7:4]
set to each table index and the other salt bits zero. Every rotation reaches
128 distinct bits, so the sweep sets the whole bitmap.

.. list-table::
   :header-rows: 1

   * - W[7:4]
     - 0 to 15
   * - Distinct bits
     - 128 for each

Admission check
---------------

The admission bits are h[2:0] XOR R_P2(sk)[31:29], so they depend on both
the source and the destination. The script checks with galois that, for every
``FIELD_ROT`` entry, the 4 low address bits (field[19:16]) and the 4 low port
bits (field[3:0]) each map onto h[2:0] with rank 3. Every aligned block of 16
consecutive addresses or ports then takes each value of h[2:0] exactly twice,
so every source is admitted on exactly two destinations of each block. The
script also counts the admitted destinations directly, for the address sweep
above and for a sweep of ports 0 to 127 in port mode, at every W[7:4] and for
each of the eight values of R_P2(sk)[31:29].

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - Rank of h[2:0] over the 4 low address or port bits
     - 3 for all 16 rotations
   * - Admitted destinations per aligned block of 16
     - 2 in each of the 256 sweep, rotation and key cases
   * - Admitted destinations per sweep of 128
     - 16 in each case

For the key of 192.0.2.1 (0x0001_0000_C000_0201) with W = 0, R_P2(sk)[31:29]
is 5 and the first admitted destination of the address sweep is 10.0.0.5.

Examples
--------

The values below were computed by the script's galois reference at full size
(IPv4 /32 key of 192.0.2.1 with destination 198.51.100.7, and the IPv6 fold
key of 2001:db8::1 with destination 2001:db8::2 and port 443 in pair mode).

.. list-table::
   :header-rows: 1

   * - Key
     - Field
     - W
     - B
     - Set
     - Fingerprint
     - h
     - Blacklist set
   * - 0x0001_0000_C000_0201
     - 0xC633_6407_0000
     - 0
     - 0
     - 0x4CC
     - 0xAA81_D982
     - 0x0320_2491
     - 0x32A
   * - 0x0001_0000_C000_0201
     - 0xC633_6407_0000
     - 0x0123_4567_89AB_CDEF
     - 0xFEDC_BA98_7654_3210
     - 0xBF9
     - 0xB3B8_ADF2
     - 0xA170_767D
     - 0x34E
   * - 0x8FC3_8C25_46FB_1EE3
     - 0x2001_0DB8_0000_0000_0000_0000_0000_0002_01BB
     - 0x0123_4567_89AB_CDEF
     - 0xFEDC_BA98_7654_3210
     - 0x98A
     - 0x654A_9993
     - 0x165F_7DD0
     - 0x249

The bitmap bit is h[6:0], so the three examples give bits 17, 125 and 80.
Their admission bits, h[2:0] ^ R_P2(sk)[31:29], are 4, 0 and 3, so only the
second example is admitted.

Checks
------

With ``--vectors``, the script writes random descriptors, modes and salts
together with the key, field and hash results of its galois reference. The
RTL of ``shm_key`` and ``shm_hash`` matched that reference on 4,000 vectors in
each of the full, layout and formal configurations, and matched the examples
above. That comparison was run outside the regression and is not kept as a
unit test, so the top-level tests are what cover these units in CI.

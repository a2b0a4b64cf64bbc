Volumetric meter hashes
=======================

The volumetric meter indexes its four count-min rows and its policer table
with the parity of a systematic cyclic encoder, as the scan detector does.
The salted key is treated as a message polynomial, and each index is the low
part of its remainder after division by a degree-32 generator. In hardware
each remainder is a one-cycle XOR network (``shm_remainder``). The key and the
sketch increment are formed by ``shm_vol_key`` at S1, and the five salted
remainders are taken by ``shm_vol_hash`` at S2. Both units are combinational,
and the stage registers are held in ``shm_vol_top``.

Notation
--------

Bit i of a vector is the coefficient of x^i. For a degree-32 generator P and
an n-bit vector v, R_P(v) is the 32-bit remainder of v(x)·x^32 modulo P(x).
The n-bit left rotation of v by r places is written rotl_n(v, r). Widths and
sizes are those of ``shm_vol_pkg`` for the configuration in use
(``CMS_IDX_W``, ``POL_SET_W`` and ``POL_SETS``).

Key
---

The 72-bit key is a tag byte over a 64-bit prefix. The address is the
descriptor's source address when the direction of the item's configuration
bank is 0 and its destination address when it is 1. Each header is keyed by
its own IPv4 flag, and L is the prefix length of its family in the item's
bank.

.. list-table::
   :header-rows: 1

   * - Family
     - Prefix length
     - Key
   * - IPv4
     - 1 to 32
     - {tag, 32'h0, addr[31:0] & mask32(L)}
   * - IPv6
     - 1 to 64
     - {tag, addr[127:64] & mask64(L)}

mask32(L) and mask64(L) keep the top L bits of the 32-bit or 64-bit value and
clear the rest.

.. list-table::
   :header-rows: 1

   * - Tag bit
     - Content
   * - 7
     - 1 for IPv6, 0 for IPv4
   * - 6
     - direction (1 for destination)
   * - 5:0
     - L - 1

Because the tag carries the family, direction and length, a key made under
one key mode never equals a key made under another. The sketch increment is
1 in packet mode and the descriptor's frame length in byte mode, and the
frame length is also passed on as the item's length. A frame length of 0 is
accepted and gives an increment of 0 in byte mode.

Salted remainders
-----------------

W is the 64-bit window salt of the item's epoch and B is the 64-bit policer
salt. As in the scan detector, the key is rotated by a salt-selected amount
before the salt is XORed in, because the remainder is linear and a plain XOR
would only move colliding pairs together to another index.

IPv4 keys are first rotated by 32 places (``V4_ALIGN_ROT``), so that the
address takes bits 63:32, where an IPv6 prefix starts. The aligned key A is

* the key itself when key bit 71 is 1 (IPv6), and
* rotl_72(key, 32) when key bit 71 is 0 (IPv4).

The alignment looks only at key bit 71, so a key written by software is hashed
exactly as a header key with the same bits.

.. list-table::
   :header-rows: 1

   * - Result
     - Definition
   * - salted row key sk_r, r = 0 to 3
     - rotl_72(A, ROW_ROT[r][W[3:0]]) ^ {8'h0, W}
   * - row index r
     - R_P(r+1)(sk_r)[CMS_IDX_W-1:0]
   * - salted policer key sp
     - rotl_72(A, POL_ROT[B[3:0]]) ^ {8'h0, B}
   * - policer set
     - R_P5(sp)[POL_SET_W-1:0], forced to 0 when ``POL_SETS`` is 1

These results are the fields ``row_index`` and ``pol_set`` of
``shm_vol_pkg::hash_t``.

Each row has its own rotation table. A rotation seldom passes the rank tests
below for four generators at once, and none of the 72 rotations passes for
all four row generators chosen here. The IPv4 alignment is needed for a
similar reason. Without it, a rotation has to pass for two windows of key
bits 32 places apart, and only 1 to 5 of the 72 rotations of each row
generator do.

Generator polynomials
---------------------

The polynomials are written with the x^32 term included. ``shm_vol_hash_pkg``
holds the low 32 bits.

.. list-table::
   :header-rows: 1

   * - Generator
     - Use
     - Constant
     - P(x)
   * - P1
     - row 0 index
     - ``POLY_ROW[0]``
     - 0x1_7871_BD21
   * - P2
     - row 1 index
     - ``POLY_ROW[1]``
     - 0x1_6666_4FD3
   * - P3
     - row 2 index
     - ``POLY_ROW[2]``
     - 0x1_759B_39B1
   * - P4
     - row 3 index
     - ``POLY_ROW[3]``
     - 0x1_4253_A145
   * - P5
     - policer set
     - ``POLY_POL_SET``
     - 0x1_85B5_C13D

Every generator is irreducible over GF(2). No two are equal, and none equals
a generator of the scan detector.

Rotation tables
---------------

.. list-table::
   :header-rows: 1

   * - Index
     - ``ROW_ROT[0]``
     - ``ROW_ROT[1]``
     - ``ROW_ROT[2]``
     - ``ROW_ROT[3]``
     - ``POL_ROT``
   * - 0
     - 0
     - 3
     - 0
     - 0
     - 5
   * - 1
     - 2
     - 4
     - 1
     - 2
     - 10
   * - 2
     - 5
     - 10
     - 16
     - 5
     - 11
   * - 3
     - 6
     - 11
     - 18
     - 9
     - 14
   * - 4
     - 7
     - 47
     - 24
     - 10
     - 16
   * - 5
     - 10
     - 51
     - 26
     - 13
     - 17
   * - 6
     - 11
     - 52
     - 32
     - 14
     - 24
   * - 7
     - 16
     - 55
     - 39
     - 15
     - 32
   * - 8
     - 20
     - 58
     - 43
     - 21
     - 35
   * - 9
     - 23
     - 62
     - 44
     - 27
     - 45
   * - 10
     - 24
     - 63
     - 47
     - 36
     - 46
   * - 11
     - 31
     - 64
     - 48
     - 39
     - 47
   * - 12
     - 43
     - 65
     - 49
     - 47
     - 55
   * - 13
     - 48
     - 66
     - 50
     - 59
     - 56
   * - 14
     - 70
     - 67
     - 54
     - 66
     - 64
   * - 15
     - 71
     - 70
     - 59
     - 67
     - 65

A rotation is permitted for a generator only when the index has full rank on
the prefix bits of every key mode. For each family, direction and prefix
length L, the map from the L prefix bits to the k index bits must have rank
min(L, k). The tag is constant within a mode and the salt is XORed after the
rotation, so neither changes the rank. With full rank, the prefixes of a
mode spread over every index bit, and no two rows can act as one on a range
of prefixes. The test is made at each index width in use:

.. list-table::
   :header-rows: 1

   * - Table
     - Remainder
     - k
   * - ``ROW_ROT[r]``
     - R_P(r+1)
     - 12, 10, 2 (``CMS_IDX_W`` at full, layout and formal size)
   * - ``POL_ROT``
     - R_P5
     - 8, 6, 1 (``POL_SET_W`` at full, layout and formal size)

Of the 72 rotations, 16, 17, 17 and 16 pass for P1 to P4, and 17 pass for
P5. Each table holds the first 16 in increasing order.

The four row indexes together are also injective on IPv4 /32 keys. For every
W[3:0] and both directions, the map from the 32 address bits to the four
stacked full-size indexes (48 bits) has rank 32. At the layout size the 40
stacked index bits also have rank 32.

Selection
---------

The constants are produced by ``scripts/gen_hash_pkg.py``, the generator of
the scan detector's constants, which writes ``rtl/shm_vol_hash_pkg.sv`` in
its meter section. It reads the three size configurations from
``shm_vol_pkg``. Candidates are drawn from NumPy's ``default_rng(72)``.
Candidate number n takes the n-th draw m of ``integers(0, 2**31)`` and is
x^32 + 2m + 1 in integer form. Candidates equal to a scan detector generator
are skipped, and the roles are filled in order, each searching onward from
the candidate after the previous choice:

#. P1, P2 and P3 are the first irreducible candidates with at least 16
   permitted row rotations (candidates 762, 1,310 and 1,421).
#. P4 is the next irreducible candidate with at least 16 permitted row
   rotations that keeps the four stacked row indexes injective on IPv4 /32
   keys (candidate 1,460).
#. P5 is the next irreducible candidate with at least 16 permitted policer
   rotations (candidate 1,817).

Candidates are screened with NumPy bit matrices. The meter section takes about
20 seconds, and the whole script about two and a half minutes.

Checks
------

The script stops with a non-zero exit status if any of the following checks
fails:

* Every generator is an irreducible polynomial of degree 32 (galois), and the
  five differ from each other and from the scan detector's six.
* For all 72 rotations and each generator, the rank test is repeated with
  galois. The matrix is built by flipping one prefix bit at a time and taking
  the change of the index through the whole chain of tag, alignment,
  rotation, salt and galois remainder. Every family, direction and prefix
  length is tested, and each table must equal the first 16 rotations that
  pass.
* The stacked rank of the four row indexes on IPv4 /32 keys is 32 for every
  W[3:0] and both directions, with galois.

The script prints the failing rotations of each table and the number of
rotations that would pass without the IPv4 alignment. With ``--check`` it
regenerates both packages and compares them with the files in ``rtl/``,
writing nothing. ``--block meter`` runs the meter section alone.

Examples
--------

The values below were computed by the script's galois reference at full
size, with W and B both set to the salt shown.

.. list-table::
   :header-rows: 1

   * - Key
     - Salt
     - Row indexes 0 to 3
     - Policer set
   * - 0x1F_0000_0000_C000_0201 (source 192.0.2.1, /32)
     - 0
     - 0x510, 0xD54, 0x198, 0xD04
     - 0xB6
   * - 0x57_0000_0000_C633_6400 (destination 198.51.100.7, /24)
     - 0x0123_4567_89AB_CDEF
     - 0xEB4, 0xB95, 0xF11, 0x75D
     - 0x60
   * - 0xAF_2001_0DB8_0000_0000 (source 2001:db8::/48)
     - 0xFEDC_BA98_7654_3210
     - 0xA21, 0x4E8, 0xE7B, 0x639
     - 0x85

At the layout size the indexes are the low 10 and 6 bits of these values,
and at the formal size the low 2 and 1 bits.

The RTL of ``shm_vol_key`` and ``shm_vol_hash`` matched an independent Python
computation of the key and of the row index remainders on 3,000 random
vectors, and matched the row indexes of the examples above, in each of the
full, layout and formal configurations. That comparison was run outside the
regression and is not kept as a unit test. The meter's top-level tests compare the policer set of every
record with the model, whose remainders the model's self-check compares with
galois, so they are what cover these units in CI.

Kallichore-ALPM interface specification
========================================

kc_alpm performs one exact-match (EM), one longest-prefix (LPM) and one ACL lookup for each parse vector it accepts,
at one parse vector per clock cycle, and returns one action record per parse vector after a fixed latency. The lookup
pipe has no backpressure. A host changes the tables through an ordered command stream and receives one receipt per
command. Changes are grouped in transactions, and a transaction becomes visible to lookups at one clock edge, its
commit.

This document describes what is seen at the ports and registers. It is written so that a testbench and a reference
model can be built from it alone. Features that the current release does not build are marked as such where they
appear, and the README lists them.

Clock and reset
---------------

The block has one clock, ``clk`` (400 MHz target), and one asynchronous active-low reset, ``rst_n``. The reset is
released inside the block through a two-flop synchronizer, so the logic leaves reset on the second rising edge of
``clk`` after ``rst_n`` rises. There is no other clock or reset domain, so a reset always resets the whole block.

While the internal reset is asserted:

* ``pv_ready``, ``res_valid``, ``irq``, ``m_axis_rcpt_tvalid``, ``s_axi_bvalid`` and ``s_axi_rvalid`` are low.
* ``s_axis_cmd_tready``, ``s_axi_awready``, ``s_axi_wready`` and ``s_axi_arready`` are low, so no transfer is accepted.
* ``pv_valid`` is ignored.

``pv_ready`` rises no later than four cycles after ``rst_n`` rises. Parse vectors presented while ``pv_ready`` is low
are ignored and produce no result. From the cycle in which ``pv_ready`` is high, every parse vector is accepted.

A reset clears every table, counter, register and queue. After the internal reset releases, an init sweep writes every
table row to the empty state. It lasts exactly 3,072 cycles, after which ``STATUS.init_done`` is set. During the sweep:

* Parse vectors are accepted. Each one returns a result after the normal latency with ``init_miss`` set, every hit
  flag clear and no error flag.
* The command stream is not accepted (``s_axis_cmd_tready`` is low).
* AXI4-Lite reads of ``ID``, ``VERSION`` and ``STATUS`` are accepted and answered. Every other AXI4-Lite read and every
  AXI4-Lite write waits, with its ready low, until the sweep ends.

A parse vector accepted after the sweep has ended never returns ``init_miss``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Signal
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``pv_valid``
     - in
     - 1
     - A parse vector is present. Accepted in every cycle in which ``pv_ready`` is high.
   * - ``pv_data``
     - in
     - 512
     - Parse vector. Byte *n* of the vector is ``pv_data[511-8n -: 8]``.
   * - ``pv_profile``
     - in
     - 6
     - Key profile used for this vector.
   * - ``pv_tag``
     - in
     - 16
     - Opaque tag, returned with the result.
   * - ``pv_ready``
     - out
     - 1
     - The lookup pipe is out of reset. Level, not a handshake.
   * - ``res_valid``
     - out
     - 1
     - A result is present. High exactly 22 cycles after each accepted ``pv_valid``.
   * - ``res_tag``
     - out
     - 16
     - ``pv_tag`` of the parse vector.
   * - ``res_record``
     - out
     - 149
     - Action record, see `Action record`_.
   * - ``s_axi_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data: ``awvalid``, ``awready``, ``awaddr``, ``awprot``, ``wvalid``,
       ``wready``, ``wdata``, ``wstrb``, ``bvalid``, ``bready``, ``bresp``, ``arvalid``, ``arready``, ``araddr``,
       ``arprot``, ``rvalid``, ``rready``, ``rdata``, ``rresp``.
   * - ``s_axis_cmd_*``
     - 
     - 
     - AXI4-Stream command slave: ``tvalid``, ``tready``, ``tdata[63:0]``, ``tlast``. ``tlast`` ends a command.
   * - ``m_axis_rcpt_*``
     - 
     - 
     - AXI4-Stream receipt master: ``tvalid``, ``tready``, ``tdata[63:0]``, ``tlast``. ``tlast`` ends a receipt.
   * - ``irq``
     - out
     - 1
     - Level interrupt, the OR of ``IRQ_STATUS & IRQ_MASK``.

Lookups
-------

Latency
~~~~~~~

A parse vector accepted in cycle *t* (``pv_valid`` and ``pv_ready`` high) produces ``res_valid`` in cycle *t* + 22,
with ``res_tag`` equal to its ``pv_tag``. Results leave in the order the parse vectors arrived. The latency is the same
for every profile, every key width and every update load, and ``res_valid`` is never high in any other cycle.

Epoch stamp
~~~~~~~~~~~

Each accepted parse vector is stamped with the committed epoch (the value of the ``EPOCH`` register) in the cycle in
which it is accepted, and the stamp is returned as ``res_record.epoch``. The lookup's answer is exactly the answer of
the tables as committed at that epoch, never a mix of two epochs. See `Transactions and versions`_.

Key profiles
~~~~~~~~~~~~

Each of the 64 key profiles selects bytes of the parse vector to build the three keys. A profile row holds:

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``em_enable``
     - 957
     - Perform the exact-match lookup.
   * - ``em_wide``
     - 956
     - EM key is 144 bits (else 72 bits).
   * - ``lpm_enable``
     - 955
     - Perform the LPM lookup.
   * - ``lpm_ipv6``
     - 954
     - LPM key is IPv6/64 (else IPv4).
   * - ``acl_enable``
     - 953
     - Perform the ACL lookup.
   * - ``acl_wide``
     - 952
     - ACL key is 320 bits (else 160 bits).
   * - ``lpm_vrf``
     - 951:940
     - VRF bits ORed into the VRF taken from the vector.
   * - ``acl_range_mask``
     - 939:924
     - Range checkers whose results enter the ACL key and the record.
   * - ``em_sel[i]``
     - 672+14i+13 : 672+14i
     - EM key byte selector *i*, *i* = 0..17.
   * - ``lpm_sel[i]``
     - 532+14i+13 : 532+14i
     - LPM key byte selector *i*, *i* = 0..9.
   * - ``acl_sel[i]``
     - 14i+13 : 14i
     - ACL key byte selector *i*, *i* = 0..37.

A byte selector is 14 bits: ``pv_byte`` in bits 13:8 and ``mask`` in bits 7:0. It yields the masked byte
``pv byte [pv_byte] & mask``. Bits above 957 are ignored. Profile rows are written through the register window
(`Register window`_) and cannot be read back. Every row is all zero after reset, so every lookup is disabled until
its profile is written.

The keys are built from the masked bytes as follows. Byte 0 is the most significant byte of each key.

* EM key: a 72-bit key is masked bytes ``em_sel[0..8]``, a 144-bit key is ``em_sel[0..17]``.
* LPM key: VRF = (``{b0, b1}`` bits 11:0) OR ``lpm_vrf``, where b0 and b1 come from ``lpm_sel[0]`` and ``lpm_sel[1]``.
  The IPv4 address is ``{b2, b3, b4, b5}`` and the IPv6/64 address is ``{b2, ..., b9}``.
* ACL key: a 160-bit key is masked bytes ``acl_sel[0..17]`` followed by the 16 range bits in the least significant
  bits. A 320-bit key is ``acl_sel[0..37]`` followed by the 16 range bits.

Range checkers
~~~~~~~~~~~~~~

Sixteen port-range checkers are shared by all profiles. Checker *i* takes the 16-bit field made of parse-vector
bytes *p* and (*p* + 1) mod 64, byte *p* the more significant, where *p* is its ``pv_byte``. Its bit is set when the
checker is enabled, ``low <= field <= high``, and bit *i* of the profile's ``acl_range_mask`` is set. The 16 bits
appear in ``res_record.range_hits`` and in the ACL key. A checker is written through the register window in one cycle,
so a lookup uses either its old or its new settings, never a mix.

Exact-match lookup
~~~~~~~~~~~~~~~~~~

The EM table holds entries of a 72-bit or a 144-bit key, a 24-bit result and a static flag. The key width is part of
the key, so a 72-bit key and a 144-bit key never match each other. A lookup with ``em_enable`` set returns
``em_hit`` and ``em_result`` of the entry whose width and key equal the lookup's, as committed at the lookup's epoch.
``em_stash`` tells that the entry was found in the overflow stash rather than in a bucket. Where an entry is placed is
not visible at the ports, except through ``em_stash`` and through which keys share a bucket (see `Hash function`_).

``em_err`` is set when any table word read by the lookup was uncorrectable. An uncorrectable word is treated as empty,
so the lookup may then miss an entry that the model holds. Correctable errors are corrected and do not change the
answer.

LPM and ACL lookups
~~~~~~~~~~~~~~~~~~~

The LPM and ACL engines are not built in the current release. Their record fields, ``lpm_valid`` and ``acl_valid``
included, are always zero.

Action record
~~~~~~~~~~~~~

``res_record`` is a packed structure of 149 bits.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Bits
     - Meaning
   * - ``epoch``
     - 148:133
     - Epoch stamped at entry.
   * - ``profile``
     - 132:127
     - ``pv_profile`` of the parse vector.
   * - ``init_miss``
     - 126
     - The vector entered during the init sweep. Every hit and error flag is then clear.
   * - ``em_valid``
     - 125
     - The profile enables the EM lookup.
   * - ``em_hit``
     - 124
     - EM hit.
   * - ``em_stash``
     - 123
     - The EM hit came from the stash.
   * - ``em_err``
     - 122
     - An uncorrectable word was read by the EM lookup.
   * - ``em_result``
     - 121:98
     - EM result, zero on a miss.
   * - ``lpm_valid``
     - 97
     - The profile enables the LPM lookup.
   * - ``lpm_hit``
     - 96
     - LPM hit (a route or a default matched).
   * - ``lpm_err``
     - 95
     - An uncorrectable word was read by the LPM lookup.
   * - ``lpm_source``
     - 94:92
     - 0 miss, 1 route, 2 L2 pivot default, 3 L1 default, 4 VRF default.
   * - ``lpm_nexthop``
     - 91:76
     - Next-hop index.
   * - ``acl_valid``
     - 75
     - The profile enables the ACL lookup.
   * - ``acl_hit``
     - 74
     - ACL hit.
   * - ``acl_err``
     - 73
     - An uncorrectable word was read by the ACL lookup.
   * - ``acl_overflow``
     - 72
     - The winning rule is in the overflow array.
   * - ``acl_action``
     - 71:48
     - Action of the winning rule.
   * - ``acl_priority``
     - 47:32
     - Priority of the winning rule.
   * - ``acl_rule_id``
     - 31:16
     - Rule ID of the winning rule.
   * - ``range_hits``
     - 15:0
     - Range-checker bits of this lookup.

``*_valid`` follows the profile's enable bit. ``*_hit``, ``*_err`` and the result fields are zero when the lookup is
not enabled.

Hash function
-------------

The EM table has two ways, A and B. Way A has banks 0 to 3 and way B banks 4 to 7, and each bank has 1,024 rows of
four slots. A slot holds one 72-bit entry, and a 144-bit entry takes an aligned slot pair (slots 0 and 1, or 2 and 3).
Each way has a 32-bit seed. For a key *k* and a seed *s*:

1. *c* = CRC-32C of the key bytes, byte 0 first: 9 bytes for a 72-bit key, 18 for a 144-bit key. This is the
   standard CRC-32C (reflected polynomial 0x82F63B78, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF), so the CRC of
   the ASCII string ``123456789`` is 0xE3069283.
2. *x* = *c* XOR *s*.
3. Each 4-bit nibble of *x* is replaced through the table
   ``0:C 1:5 2:6 3:B 4:9 5:0 6:A 7:D 8:3 9:E A:F B:8 C:4 D:7 E:1 F:2``, giving *y*.
4. *m* = *y* XOR rotl(*y*, 7) XOR rotl(*y*, 19), where rotl is a 32-bit left rotation.
5. row = *m*\ [9:0], first bank = *m*\ [11:10], second bank = first bank XOR {*m*\ [12], 1}.

A key has four candidate buckets: the first and second banks of way A at way A's row, and the first and second banks
of way B at way B's row. Every entry not in the stash sits in one of its four candidate buckets. Seeds reset to
0x9E3779B9 (way A) and 0x7F4A7C15 (way B).

Table capacity
--------------

The EM table has 32,768 slots and a 64-entry stash. The stash holds entries that found no room in their buckets and,
during a cuckoo move, the copy of the moving entry. Entries 60 to 63 are reserved for these copies, so at most 60
entries overflow into the stash. With random keys, ``CUCKOO_BOUND`` at 64 and the reset seeds, the first failed insert
comes at the load factors (bucket slots used over 32,768) in the table below, as measured by the update engine's
unit testbench. The failure is then ``CHAIN_TOO_LONG`` with the 60 overflow entries in use.

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Keys inserted
     - Load factor at the first failure
   * - 72-bit
     - 99.7%
   * - 144-bit
     - 98.4%
   * - Even mix (each key 72-bit or 144-bit with equal chance)
     - 95.9%

Entries are placed by a fixed rule, so a model that tracks every command can tell where each entry is. A slot or
stash entry is free when it is empty at the committed epoch and its word is not uncorrectable. A slot is valid when it
holds a valid (not pending) entry and its word is not uncorrectable. A 144-bit entry is valid when both of its slots
are.

Placement
~~~~~~~~~

The candidate buckets of a key are numbered 0 to 3 in the order A first bank, A second bank, B first bank, B second
bank. A bucket has room for a 72-bit entry when it has a free slot. It has room for a 144-bit entry when it has a free
aligned pair, or when it has two free slots and the other slot of pair (2, 3) holds a valid 72-bit entry.

* A 72-bit entry goes to the candidate bucket with room that has the most free slots, the lowest number on a tie, in
  its lowest free slot.
* A 144-bit entry goes to the candidate bucket with room that has the most free slots, the lowest number on a tie, in
  its lowest free aligned pair. When that bucket has no free aligned pair, it is compacted: the 72-bit entry of pair
  (2, 3) moves to the free slot of pair (0, 1), and the 144-bit entry takes slots 2 and 3. The compaction and the
  placement are one row write.
* A modify places the new copy by the same rule. The old copy's slots are not free during the command. When no
  bucket has room, the new copy goes to the lowest free stash entry among entries 0 to 59, and when none is free the
  modify fails with ``TABLE_FULL``. A modify never starts a cuckoo chain.

Cuckoo chain
~~~~~~~~~~~~

When no candidate bucket has room for a new key and ``CUCKOO_BOUND`` is not 0, the key displaces an entry of one of
its buckets, the displaced entry is placed by the rule above or displaces another entry of one of its own buckets,
and so on. The entry that is looking for a place is called the mover. The new key is the first mover, and each
displaced entry is the next.

The choices come from a 16-bit LFSR *r*, reset to 0xACE1, which is never reset otherwise. It shifts left by one with
the new bit 0 equal to *r*\ [15] XOR *r*\ [13] XOR *r*\ [12] XOR *r*\ [10] (polynomial
x\ :sup:`16` + x\ :sup:`14` + x\ :sup:`13` + x\ :sup:`11` + 1), exactly once after each displacement, and at no
other time. A displacement uses the value before the shift.

A displacement by a mover *M* picks its victim as follows. Let *o* be the number, among *M*'s candidate buckets, of
the bucket that *M* was displaced from (none for the new key).

1. The first bucket tried is *c* = *r*\ [1:0]. When *c* equals *o*, it is *c* XOR {*r*\ [2], 1} instead.
2. The buckets are tried in the order *c*, *c* + 1, *c* + 2, *c* + 3 (modulo 4), skipping *o*. The first bucket
   that holds an eligible victim is used.
3. A 72-bit mover tries the slots *r*\ [5:4], *r*\ [5:4] + 1, ... (modulo 4). A slot is eligible when it is valid.
   The victim is the entry in that slot, a 72-bit entry or the 144-bit entry of its pair. The mover takes the slot of
   a 72-bit victim, or the even slot of a 144-bit victim's pair, whose odd slot is then left empty.
4. A 144-bit mover tries the pairs *r*\ [4] and then the other pair. A pair is eligible when it holds a valid 144-bit
   entry, or one valid 72-bit entry and one free slot. The victim is that entry, and the mover takes the pair.

Pending entries are never eligible, so a chain never moves the new key or another pending entry between rows. Each
row write that puts a displaced entry into a bucket, by displacing another entry or by placement, is a move. The
displaced entries are numbered 1, 2, ... in order, and entry *n* is put back by move *n*.

The chain ends when a displaced entry is placed, and the insert then proceeds as an insert into the slot that the new
key took. It reaches its bound when displaced entry ``CUCKOO_BOUND`` has no room, or when a displaced entry has no
room and no eligible victim, so the chain makes at most ``CUCKOO_BOUND`` moves (at most 64). It is then rolled back:
the last displaced entry goes back to its old place, which displaces the entry before it, and so on until entry 1
takes its old place back from the new key. Each of these writes restores exactly the slots that its displacement
changed, so afterwards every bucket holds what it held before the command.

After a rollback, or when the new key has no eligible victim in any of its buckets, the new key goes to the lowest
free stash entry among entries 0 to 59. When none is free the insert fails with ``CHAIN_TOO_LONG`` and nothing has
changed. With ``CUCKOO_BOUND`` at 0 no chain is tried, and an insert with no room and no free stash entry fails with
``TABLE_FULL``.

Moves and lookups
~~~~~~~~~~~~~~~~~

Every entry stays findable by lookups of every epoch in every cycle of a chain. Before a row write overwrites a valid
entry, the entry is copied into a free stash entry among 60 to 63. The copy is emptied one drain (22 cycles) after
the row write that puts the entry back into a bucket has completed, and every copy is empty before the command
commits or fails. While an entry is only in its copy, a lookup of it returns ``em_stash`` set, so ``em_stash`` of an
entry that a command moves can take either value until the command's receipt. Compaction inside one row needs no
copy. The hit and age bits of a slot are not changed by a move or a compaction.

Rehash
~~~~~~

``REHASH`` moves every entry of one way to the buckets of a new seed in the background, while lookups and commands
go on. A cursor walks the rows of the way in order, starting at row 0. Every slot carries a generation bit, and each
way has a current generation, 0 after reset. While a rehash of way *w* runs, a key whose row in way *w* under the old
seed is below the cursor is looked for in way *w* at the buckets of the new seed, in slots of the other generation.
Every other key is looked for at the buckets of the old seed, in slots of the current generation. Lookups and commands
apply the same rule, so an insert during a rehash goes where lookups will look for it, and a delete or a modify finds
its key whether or not the key has moved. The other way is not affected, and entries in the stash are not rehashed
(they are found by key).

The rehash works on one row at a time, and only while no command is in progress. For the cursor row it:

1. reads the row in the four banks of way *w*,
2. writes a copy of every valid entry of the current generation, in the other generation, at its bucket under the new
   seed, one entry after the other in bank order and then slot order,
3. advances the cursor,
4. waits a drain (22 cycles), and then empties the old slots of the row with one write per bank.

A copy is placed by the rule of `Placement`_ restricted to the two buckets of way *w* at its new row (the first bank
numbered first), without compaction and without a cuckoo chain. An uncorrectable slot is not copied and stays as it
is. A row without an entry of the current generation advances the cursor without a drain. At the advance past row
1,023 the way's seed becomes the new seed, the way's generation flips and the rehash ends, all at one clock edge. The
old slots of row 1,023 are emptied a drain later.

When a copy finds no room, the copies already written for the row are emptied, which no lookup can notice because the
cursor has not passed the row. The rehash then pauses at that row with nothing of it moved. It resumes, with the whole
row, after the next ``EM_DELETE`` answered ``OK``, and it pauses again if the row still does not fit.

A command that arrives while a row is in progress waits until the row is finished, and the rehash starts no row while
a command is in progress or while one of its notices waits to be sent. A rehash changes no lookup answer, commits
nothing and leaves ``EPOCH`` and ``EM_COUNT`` unchanged. The hit and age bits of a copy's slots are cleared when the
copy is written, so an entry's bits restart from zero when it moves, and the bits of the emptied old slots are left as
they are.

Receipts of a rehash
^^^^^^^^^^^^^^^^^^^^

The receipt of ``REHASH`` is sent when the command is accepted, with code ``OK`` and the current epoch. A ``REHASH``
while a rehash runs or is paused is answered ``BAD_COMMAND`` and changes nothing.

When the rehash ends or pauses, the block sends a notice. A notice is a receipt that answers no command: its opcode is
``REHASH``, its cookie is that of the ``REHASH`` command that started the rehash, and its epoch is the current epoch.
At the end its code is ``OK`` and ``info`` is 1,024. At a pause its code is ``TABLE_FULL`` and ``info`` is the row of
the cursor. A notice leaves at the row boundary where it arises, after the receipt of every command that started
before that boundary and before the receipt of every later command, a malformed one included. Notices are counted in
``RECEIPTS`` but not in ``COMMANDS``, and they wait for room in the receipt queue like every receipt.

What a model can check
^^^^^^^^^^^^^^^^^^^^^^

How many rows the rehash finishes between two commands depends on timing (receipt backpressure, maintenance grants
and lookup traffic), so a reference model cannot tell where the entries placed during a rehash go. While a rehash
runs, and until its end notice, a model must accept any placement that the rules above allow, including whether an
insert or a modify goes to a bucket or to the stash, and an insert may then fail with ``TABLE_FULL`` or
``CHAIN_TOO_LONG`` where the model found room, or the reverse. It can still check exactly that every lookup finds
exactly the keys of the table of its epoch, with their results, that deletes are answered ``OK`` or ``NOT_FOUND`` as
the model predicts, ``EM_COUNT``, the epochs of all receipts, and the order and cookies of the notices. A model that
is told the cursor at which each command starts can replay the rehash row by row and predict every placement.

Row writes
~~~~~~~~~~

A command writes its rows in this order. With error injection armed, the first of them takes the injection.

1. Without a chain, the row of the new copy, then the row of the old copy (one write when both are in the same row).
2. With a chain, the row of the new key's slot, then one write per move in move order, then, after a rollback, one
   write per restored place from the last displaced entry back to the first.
3. After the commit, every row that holds a pending entry of the command, again in the order of its first write, to
   settle it. A chain that was rolled back leaves no pending entry in a row.

An entry in the stash is written without a row write.

Command stream
--------------

Commands are sequences of 64-bit beats on ``s_axis_cmd``, the last one marked by ``tlast``. Beat 0 is the header:

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 63:56
     - Command, see below.
   * - ``flags``
     - 55:48
     - Per-command flags.
   * - ``cookie``
     - 47:32
     - Returned unchanged in the receipt.
   * - ``arg``
     - 31:0
     - Per-command argument.

.. list-table::
   :header-rows: 1
   :widths: 16 10 14 60

   * - Command
     - Opcode
     - Beats
     - Format
   * - ``EM_INSERT``
     - 0x10
     - 3 or 4
     - ``flags[0]`` wide, ``flags[1]`` static, ``arg[23:0]`` result. A 72-bit key: beat 1 is key[63:0], beat 2 is
       {56 zero bits, key[71:64]}. A 144-bit key: beat 1 is key[63:0], beat 2 is key[127:64], beat 3 is
       {48 zero bits, key[143:128]}.
   * - ``EM_DELETE``
     - 0x11
     - 3 or 4
     - ``flags[0]`` wide, key beats as for ``EM_INSERT``. ``arg`` is ignored.
   * - ``BEGIN``
     - 0x01
     - 1
     - Open a transaction, ``flags[0]`` all-or-nothing. Not built in the current release.
   * - ``COMMIT``
     - 0x02
     - 1
     - Commit the open transaction. Not built in the current release.
   * - ``ABORT``
     - 0x03
     - 1
     - Abort the open transaction. Not built in the current release.
   * - ``LPM_INSERT``, ``LPM_DELETE``
     - 0x20, 0x21
     - 3
     - ``flags[0]`` IPv6, ``arg[15:0]`` next hop, ``arg[22:16]`` prefix length; beat 1 is {52 zero bits, VRF};
       beat 2 is the address (IPv4 in bits 31:0). Not built in the current release.
   * - ``ACL_INSERT``, ``ACL_DELETE``, ``ACL_GROUP``
     - 0x30 to 0x32
     - 
     - Not built in the current release.
   * - ``REHASH``
     - 0x40
     - 1
     - ``flags[0]`` way (0 for A, 1 for B), ``arg`` the new seed. Other flag bits are ignored. See `Rehash`_.
   * - ``SET_SPLIT``, ``AUDIT``
     - 0x41, 0x42
     - 
     - Not built in the current release.

A command is malformed when its opcode is not one listed as built, when it has fewer or more beats than its opcode
and flags require, or when a zero-padding bit of a key beat is set. A malformed command changes nothing and is
answered with ``BAD_COMMAND``, carrying the opcode and cookie of its beat 0. When a command has more beats than
required, the block discards beats up to and including the next ``tlast`` and answers that whole run with one
``BAD_COMMAND`` receipt. A command whose ``tlast`` comes early is answered at that ``tlast``. Commands not built in the
current release are answered with ``BAD_COMMAND``. A malformed command can be answered as soon as it is known to be
malformed, before the rest of its beats have arrived.

Commands run one at a time, in arrival order. The command queue holds 64 beats, and ``s_axis_cmd_tready`` falls when
it is full.

Receipts
--------

Every command, malformed or not, gets exactly one receipt, and receipts leave in command order. A rehash also sends
notices, which are receipts of their own (see `Receipts of a rehash`_). A receipt is one beat with ``tlast`` set:

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 63:56
     - Opcode of the command.
   * - ``code``
     - 55:48
     - Outcome, see below.
   * - ``cookie``
     - 47:32
     - Cookie of the command.
   * - ``epoch``
     - 31:16
     - Committed epoch after the command.
   * - ``info``
     - 15:0
     - Zero, except in a rehash notice.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - Applied.
   * - 1
     - ``TABLE_FULL``
     - No room for the entry. Nothing changed.
   * - 2
     - ``CHAIN_TOO_LONG``
     - The cuckoo chain reached its bound and was rolled back. Nothing changed.
   * - 3
     - ``UNSUPPORTED_MASK``
     - ACL mask matches no group and the overflow array is full, or an LPM length exceeds the family's width.
   * - 4
     - ``NOT_FOUND``
     - Delete of an absent entry. Nothing changed.
   * - 5
     - ``UNCORRECTABLE``
     - The command needed a word that is uncorrectable. Nothing changed.
   * - 6
     - ``ABORTED``
     - The transaction was aborted.
   * - 7
     - ``TXN_TOO_LARGE``
     - The transaction log would overflow. Nothing changed.
   * - 8
     - ``BAD_COMMAND``
     - Malformed or not supported. Nothing changed.

The receipt queue holds 64 beats. When it is full, the engine stops before its next receipt and takes no further
command, so receipts are never lost. Backpressure on ``m_axis_rcpt_tready`` can therefore stall the command stream.

Exact-match commands
~~~~~~~~~~~~~~~~~~~~

``EM_INSERT`` of a key that is not in the table adds it. ``EM_INSERT`` of a key that is already there modifies it: the
new result and static flag replace the old ones in one commit, and the answer of a lookup is always either the whole
old entry or the whole new one. A modify needs a free slot for the new copy, so it can fail with ``TABLE_FULL``. An
insert of a new key whose candidate buckets are full runs a cuckoo chain, and fails with ``CHAIN_TOO_LONG`` when the
chain is rolled back and no overflow stash entry is free (see `Table capacity`_). An ``EM_INSERT`` that repeats an entry exactly, with the same result and static flag, changes nothing: it is answered
``OK`` without a commit, and the entry and its hit bits stay as they are.
``EM_DELETE`` removes the key, or answers ``NOT_FOUND``. An insert or a delete that reads an uncorrectable word in one
of the key's four candidate buckets fails with ``UNCORRECTABLE`` and changes nothing.

Transactions and versions
-------------------------

The committed epoch is a 16-bit register, 0 after reset, read as ``EPOCH``. It wraps from 0xFFFF to 0. In the
current release every command is its own transaction. A command that changes a table is applied as follows:

1. Its changes are written as pending entries. A pending entry is invisible to lookups stamped with the current epoch.
2. Commit: the epoch increments by one, at one clock edge. Lookups accepted from the next cycle on are stamped with
   the new epoch and see every change of the command; lookups stamped earlier never see any of it.
3. The block waits until no lookup stamped with the old epoch is left in the pipe, then turns the pending entries
   into plain ones. This is invisible at the ports.
4. The receipt is sent with ``code`` ``OK`` and the new epoch.

A command that fails, or is malformed, changes nothing and does not raise the epoch. Its receipt carries the current
epoch. No command starts before the previous one has finished step 3, so at most two epochs are ever in the pipe.

Consequently a reference model can keep the table of each epoch: epoch *E* + 1 is epoch *E* with the one command whose
receipt carries code ``OK`` and epoch *E* + 1 applied. Every result must equal a lookup in the table of
``res_record.epoch``. A result's epoch is never lower than that of an earlier result.

The full protocol, with pending states, parity tags and the row-based settle, is described in :doc:`protocol`.

Registers
---------

The AXI4-Lite slave has one 16-bit byte address space of 32-bit registers. Accesses must be aligned, ``wstrb`` is
ignored (every write writes the whole register), and ``awprot`` and ``arprot`` are ignored. Reads and writes of
unmapped addresses return ``SLVERR`` and change nothing. Writes to read-only registers return ``OKAY`` and change
nothing. The slave handles one read and one write at a time, and accepts ``AW`` and ``W`` in either order.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Address
     - Name
     - Access
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x4B434150.
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000.
   * - 0x0008
     - ``STATUS``
     - RO
     - Bit 0 ``init_done``, bit 1 ``busy`` (a command is in progress), bit 2 ``txn_open``, bit 3 ``rehash_active`` (a
       rehash runs or is paused),
       bit 4 ``cmd_empty`` (command queue empty), bit 5 ``rcpt_full`` (receipt queue full).
   * - 0x000C
     - ``EPOCH``
     - RO
     - Bits 15:0 the committed epoch.
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - Bit 0 correctable ECC error, bit 1 uncorrectable ECC error, bit 2 ``BAD_COMMAND`` receipt sent, bit 3 init
       sweep done, bit 4 hit update dropped. A bit is set by its event and cleared by writing 1.
   * - 0x0014
     - ``IRQ_MASK``
     - RW
     - Bits 4:0, 1 enables the bit of ``IRQ_STATUS`` onto ``irq``. Reset 0.
   * - 0x0018
     - ``EM_COUNT``
     - RO
     - Bits 15:0 the number of EM entries, in buckets and stash, at the committed epoch.
   * - 0x001C
     - ``REHASH_STATUS``
     - RO
     - Bits 9:0 the cursor row, bit 16 the way under rehash, bit 17 ``paused``. The cursor reads 0 when no rehash is
       active.
   * - 0x0020
     - ``EM_SEED_A``
     - RW
     - Seed of way A. A write takes effect only while the EM table is empty, no command is in progress and no rehash
       is active, and is otherwise ignored. A read returns the seed in force, which a rehash of the way replaces at
       its end.
   * - 0x0024
     - ``EM_SEED_B``
     - RW
     - Seed of way B, with the same rule.
   * - 0x0028
     - ``CUCKOO_BOUND``
     - RW
     - Bits 6:0, the cuckoo chain bound, reset 64. A value above 64 is stored as 64.
   * - 0x0030
     - ``ERR_LOG_INFO``
     - RO
     - Bit 31 valid, bit 30 uncorrectable, bits 27:24 table (0 EM), bits 20:16 bank, bits 3:0 slot.
   * - 0x0034
     - ``ERR_LOG_ROW``
     - RO
     - Bits 12:0 row of the logged error.
   * - 0x0038
     - ``ERR_LOG_CLEAR``
     - WO
     - Writing bit 0 as 1 clears the log.
   * - 0x0040
     - ``ERR_INJ_CTRL``
     - RW
     - Bit 0 arm, bits 7:4 table (0 EM), bits 11:8 slot, bit 12 double. Arm clears itself when the injection is made.
   * - 0x0044
     - ``ERR_INJ_BITS``
     - RW
     - Bits 9:0 first bit position, bits 25:16 second bit position.
   * - 0x0050
     - ``WIN_CTRL``
     - WO
     - Bits 31:30 operation (1 write profile row, 2 write range checker), bits 5:0 index. Reads return 0.
   * - 0x0080 + 4 *w*
     - ``WIN_DATA[w]``
     - RW
     - Window data word *w*, *w* = 0..31.
   * - 0x0100 + 8 *n*
     - ``RANGE_BOUNDS[n]``
     - RO
     - Checker *n*: bits 15:0 low, bits 31:16 high.
   * - 0x0104 + 8 *n*
     - ``RANGE_SEL[n]``
     - RO
     - Checker *n*: bit 31 enable, bits 5:0 ``pv_byte``.
   * - 0x0200
     - ``CNT_SNAPSHOT``
     - WO
     - Any write copies every counter into its snapshot.
   * - 0x0300 + 8 *k*
     - ``CNT_LO[k]``
     - RO
     - Snapshot of counter *k*, bits 31:0.
   * - 0x0304 + 8 *k*
     - ``CNT_HI[k]``
     - RO
     - Snapshot of counter *k*, bits 63:32.

Register window
~~~~~~~~~~~~~~~

A profile row or a range checker is written by filling ``WIN_DATA`` and then writing ``WIN_CTRL``. The row or checker
is written in one cycle, so no lookup sees part of it.

* Profile row *i*: ``WIN_DATA[w]`` holds profile bits 32 *w* + 31 : 32 *w*, for *w* = 0..29. Operation 1, index *i*.
* Range checker *n*: ``WIN_DATA[0]`` holds low (bits 15:0) and high (bits 31:16); ``WIN_DATA[1]`` holds enable
  (bit 31) and ``pv_byte`` (bits 5:0). Operation 2, index *n* (0..15).

An operation of 0 or 3, or a range-checker index above 15, writes nothing. Every parse vector accepted in or after the
cycle in which ``bvalid`` of the ``WIN_CTRL`` write is first high uses the new row or checker. A parse vector accepted
before the ``WIN_CTRL`` write's address and data have both been accepted uses the old one. A parse vector in between
uses one of the two, never a mix.

Counters
~~~~~~~~

Counters are 64 bits wide and wrap. ``CNT_SNAPSHOT`` copies all of them in one cycle, and the ``CNT_LO`` and ``CNT_HI``
registers read the copy, so the two halves and all counters are read consistently. A snapshot includes every event
that happened at least two cycles before the ``CNT_SNAPSHOT`` write was accepted, and none that happened after it.
Events in between may or may not be included. Results count as events in the cycle of their ``res_valid``. Commands
count when the engine takes them from the command queue and receipts when the engine puts them into the receipt
queue, so a snapshot taken while the receipt queue is backpressured can count receipts that have not left yet.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - *k*
     - Counter
     - Counts
   * - 0
     - ``LOOKUPS``
     - Results.
   * - 1
     - ``EM_HITS``
     - Results with ``em_hit``.
   * - 2
     - ``STASH_HITS``
     - Results with ``em_stash``.
   * - 3
     - ``LPM_HITS``
     - Results with ``lpm_hit``.
   * - 4
     - ``ACL_HITS``
     - Results with ``acl_hit``.
   * - 5
     - ``ECC_CORRECTED``
     - Corrected words read by lookups.
   * - 6
     - ``ECC_UNCORRECTABLE``
     - Uncorrectable words read by lookups.
   * - 7
     - ``COMMANDS``
     - Commands taken.
   * - 8 to 16
     - ``RECEIPTS[code]``
     - Receipts sent with code 0 to 8.
   * - 17
     - ``COMMITS``
     - Epoch increments.
   * - 18
     - ``ABORTS``
     - Aborted transactions.
   * - 19
     - ``AGED``
     - Entries removed by the aging scan.
   * - 20
     - ``MNT_STALLS``
     - Cycles in which a maintenance access waited for a table port.
   * - 21
     - ``HIT_DROPS``
     - Hit-bit updates dropped (see `Hit and age bits`_).

Error handling
--------------

Every table word carries a SECDED code. An EM slot is one 111-bit codeword. A single-bit error is corrected where the
word is read, and a double-bit error is detected as uncorrectable. Each erroneous word read by a lookup increments
``ECC_CORRECTED`` or ``ECC_UNCORRECTABLE``, so a lookup that reads four buckets holding one bad slot counts one. Every
erroneous word read by a lookup or by the update engine sets the matching ``IRQ_STATUS`` bit and is offered to the
error log.

The error log holds one event: the first after it was cleared, except that an uncorrectable event replaces a logged
correctable one.

When the update engine rewrites a row, slots that the command does not change are written back corrected if they were
correctable and unchanged (still uncorrectable) if they were not, so a detected error is never turned into a clean
wrong entry. A correctable slot therefore becomes clean at the next write of its row, and an uncorrectable slot stays
uncorrectable. In the current release nothing clears an uncorrectable slot, so a key whose buckets hold one can
neither be inserted nor deleted.

Error injection
~~~~~~~~~~~~~~~

Writing ``ERR_INJ_CTRL`` with arm set makes the next row write of the update engine to the chosen table (in the order
given in `Table capacity`_) flip one bit
(``double`` clear) or two bits (``double`` set) of the chosen slot's codeword as it is written. Bit positions run from
0 to 110 for an EM slot, and a position beyond the codeword flips nothing. Two equal positions cancel. A slot number
above 3 flips nothing in an EM row, but the write still takes the arm. The flip applies
to whatever the write puts in that slot, changed or not. Arm clears itself when the write is made.

Hit and age bits
~~~~~~~~~~~~~~~~

Every EM slot and stash entry has a hit bit and a two-bit age, set by lookups that hit it. They are not visible at
the ports in the current release. When the update engine places an entry, it clears that slot's bits, and a lookup
hit that meets this clear in the same cycle is dropped and counted in ``HIT_DROPS``, whichever slot the hit names.

Rules for parts not yet built
-----------------------------

The following rules bind the parts that later releases add. They are stated here so that the tests can be planned
with them.

* When the audit clears an uncorrectable LPM route slot, the engine recomputes from the surviving routes every L2 and
  L1 default that could have come from that bucket, and publishes the cleared slot and the new defaults in one
  commit. A withdrawn or cleared route never forwards through a copied default.
* The ACL holds 4,096 rules for any division of them into 1 to 16 groups, whatever the sizes of the groups.
* A pending-add of the open transaction that a later command of the same transaction modifies or deletes is
  rewritten in place or emptied, never turned into a pending-delete, so it stays invisible until the commit.
* A cuckoo move copies the moving entry into a move-reserve stash entry before its old slot is overwritten, and the
  copy is freed one drain after the entry is written at its new slot, before the next command starts.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requests
     - Outcome
   * - A table update and lookups in flight
     - Each lookup answers from the table of its stamped epoch. The order inside a command is not visible.
   * - A profile or range-checker write and a lookup using it
     - As stated in `Register window`_: old or new, never a mix.
   * - A counter event and a snapshot
     - As stated in `Counters`_.
   * - A lookup hit and the update engine's clear of hit bits in the same cycle
     - The clear wins, and the hit update is dropped and counted, whichever slot it names.
   * - A command and the init sweep
     - The command waits until the sweep has ended.
   * - An AXI4-Lite access in the first cycle after reset
     - Not accepted until the internal reset has released; then as stated in `Clock and reset`_.
   * - A seed write and a command in progress
     - The write is ignored.
   * - A command and a rehash row in progress
     - The command starts when the row is finished. The rehash starts no row while a command is in progress.
   * - A read and a write on AXI4-Lite in the same cycle
     - Both are served. A read of the register being written returns either the old or the new value.
   * - A lookup stream and the update engine's table accesses
     - The update engine's access to a table row waits while lookups use other rows of the same memory sub-bank in
       every cycle, so a command can be delayed by such a stream (counted in ``MNT_STALLS``). A lookup stream that
       reads the same row never delays it.

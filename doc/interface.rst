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

A reset clears every table, counter, register and queue, except the EM hit and age bits of bucket slots (see
`Hit and age bits`_). After the internal reset releases, an init sweep writes every table row to the empty state. It
lasts exactly 3,072 cycles, after which ``STATUS.init_done`` is set. During the sweep:

* Parse vectors are accepted. Each one returns a result after the normal latency with ``init_miss`` set, every hit
  flag clear and no error flag.
* The command stream is not accepted (``s_axis_cmd_tready`` is low).
* AXI4-Lite reads of ``ID``, ``VERSION`` and ``STATUS`` are accepted and answered. Every other AXI4-Lite read and every
  AXI4-Lite write waits, with its ready low, until the sweep ends.

A parse vector accepted on the 3,075th rising edge of ``clk`` after ``rst_n`` rises, or later, never returns
``init_miss``, and one accepted on an earlier edge always does.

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
     - 184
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
   * - ``res_em_first``
     - 959
     - When EM and LPM both hit, the EM result wins. See `Result merge`_.
   * - ``res_em_fallback``
     - 958
     - An LPM hit may forward when the enabled EM lookup missed.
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
``pv byte [pv_byte] & mask``. Bits above 959 are ignored. Profile rows are written through the register window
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

LPM lookup
~~~~~~~~~~

The LPM engine answers every lookup whose profile sets ``lpm_enable`` with the longest route of the lookup's family
and VRF that covers its address, as committed at the lookup's epoch. The key is the 12-bit VRF followed by the
address, 44 bits for IPv4 and 76 bits for IPv6/64, and a route of address length *L* is a prefix of that key of
length 12 + *L*. Routes of length 0 are the VRF defaults.

The tables are read at fixed pipe stages. The 512 L1 entries are compared in one cycle, and the longest visible
entry of the lookup's family selects one L2 version (1 to 4 rows of 16 pivots, one row per bank). The longest pivot
of those rows that covers the key selects one L3 bucket, which is one row half for IPv4 and the same row of both
halves for IPv6. The VRF default row of the lookup's VRF is read by every enabled lookup. The result is registered
in stage 19 and reaches the action record at the fixed lookup latency.

Result fields
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``lpm_hit``
     - A route or a default answered the lookup.
   * - ``lpm_source``
     - Where the answer came from (table below). 0 exactly when ``lpm_hit`` is clear.
   * - ``lpm_nexthop``
     - Next-hop index of the answer, zero on a miss.
   * - ``lpm_err``
     - An uncorrectable word was read by this lookup.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - ``lpm_source``
     - Name
     - Answer
   * - 0
     - miss
     - No route of the family and VRF covers the address, and the VRF has no default for the family.
   * - 1
     - route
     - Longest matching route of the L3 bucket.
   * - 2
     - pivot default
     - Default of the matched L2 pivot, the longest route covering the pivot that is shorter than it and not shorter
       than its L1 entry.
   * - 3
     - L1 default
     - Default of the matched L1 entry, the longest route shorter than the entry that covers it.
   * - 4
     - VRF default
     - The route of length 0 of the lookup's VRF and family.

The fallback runs in that order, so a route of the bucket wins over the pivot default, the pivot default over the
L1 default and the L1 default over the VRF default. Defaults never hold a route of length 0. An L1 entry or a pivot
shorter than 12 bits spans several VRFs, and its default flag is ignored.

A lookup disabled by its profile, or one that entered during the init sweep, reads no table and returns all four
fields as zero.

Versions
^^^^^^^^

A lookup uses the parity of its epoch for every table. An L1 entry, a route slot or a pending VRF default is visible
by the common state and tag rule. An L1 entry with a valid next version uses that version (its L2 rows and default)
when the next tag equals the lookup's parity, and its current version otherwise. A VRF default word uses its next
value under the same rule. L2 rows carry no state because they are never changed once an L1 version points to them.

Every field of an L1 entry that a lookup uses is taken in the one cycle that compares it. A write, settle or abort of
the L1 array in any later cycle does not reach that lookup. Settle turns pending-add entries valid, pending-delete
entries empty and next versions current. Abort turns pending-add entries empty, pending-delete entries valid and
drops next versions. Both act on all 512 entries in one cycle.

LPM memory errors
^^^^^^^^^^^^^^^^^

Every pivot, route slot and VRF default is its own SECDED word, and lookups use corrected data. An uncorrectable
word is treated as empty. Such a pivot or route slot never matches, an IPv6 route is lost when either of its two
words is uncorrectable, and an uncorrectable VRF word gives no default for its family. The lookup then answers from
what remains by the same fallback, which can be a shorter route or a miss.

``lpm_err`` and the error counters cover every word the lookup reads, whether or not the answer needed it.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Table
     - Read by a lookup
     - Words
   * - L2
     - Every row of the picked L1 version, none when no L1 entry matches
     - 16 per row
   * - L3
     - The bucket of the matched pivot, none when no pivot matches or the pivot has no bucket
     - 16 (IPv4) or 32 (IPv6)
   * - VRF
     - The row of the lookup's VRF, always
     - 2 (both families)

Each word read by a lookup adds one to the corrected or the uncorrectable count. Maintenance reads set the
error interrupt status and the error log but are not counted. The error log event of an ALPM word names the table
(``TBL_L2``, ``TBL_L3`` or ``TBL_VRF``), the bank (L2 bank 0 to 3, L3 half 0 or 1, 0 for the VRF table), the row and
the slot.

Errors are injected into the ALPM tables as into the others (see `Error injection`_).

Checking LPM answers
^^^^^^^^^^^^^^^^^^^^

A model that holds the route set of each epoch in flight can check a lookup without knowing where routes are
placed:

* ``lpm_hit`` and ``lpm_nexthop`` equal those of the longest route of the family and VRF that covers the address,
  in the set of the lookup's epoch.
* ``lpm_source`` is 4 exactly when that route has length 0. Otherwise it is 1, 2 or 3, as placement decides.
* When no uncorrectable word exists in the ALPM tables, ``lpm_err`` is clear. When one exists, a lookup may miss a
  route the model holds and must then set ``lpm_err``.

ACL lookup
~~~~~~~~~~

The ACL table holds up to 4,096 ternary rules in 32 hashed banks and a 256-entry overflow array. Each bank has 64
rows of 4 slots, and a slot holds one rule of 160 or 320 bits. Every bank belongs at run time to one of up to 16
groups. A group fixes the rule width and one mask, so every rule of a group cares about the same key bits and its
stored value is the rule value under that mask. A group with *k* banks is a *k*-choice hash table. The overflow
array holds rules with a mask of their own, for example rules whose mask matches no group or whose rows are full.

Every lookup with ``acl_enable`` set in its profile reads one row in each bank that can hold a rule of its width,
compares all 256 overflow entries, and returns the best matching rule.

Configuration
^^^^^^^^^^^^^

The update engine holds the group and bank configuration and changes it with ``ACL_GROUP``.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - group ``valid``
     - 1
     - The group is in use.
   * - group ``wide``
     - 1
     - Rules and keys of the group are 320 bits (else 160 bits).
   * - group ``mask``
     - 320
     - Key bits the group's rules care about. A 160-bit group uses bits 159:0, and bits 319:160 must be zero.
   * - bank ``valid``
     - 1
     - The bank belongs to a group.
   * - bank ``group``
     - 4
     - The bank's group.
   * - bank ``seed``
     - 32
     - Hash seed of the bank.

A group or bank may change only while the banks concerned hold no rules (every slot empty). The lookup keeps a copy
of each bank's group mask, refreshed four banks per cycle, so a change reaches the slot compare of every bank within
8 cycles. This is shorter than any command that can make a rule of that bank visible.

Keys
^^^^

The ACL key built from the profile is 160 or 320 bits (``acl_wide``). A 160-bit key occupies bits 159:0 of the
320-bit key field, and its bits 319:160 are zero. In both widths the 16 range-checker bits are the least significant
bits, so rules can match on range results like any other key bits.

Match rule
^^^^^^^^^^

A lookup of key *K*, width *w* and epoch parity *p* (bit 0 of the epoch stamp) matches:

* a rule in slot *s* of the row read in bank *b* when bank *b* is valid, its group *g* is valid with width *w*, the
  slot's state is visible at parity *p*, the slot is not uncorrectable, and ``slot.value == K & mask(g)`` over all 320
  bits. The slot's own ``wide`` bit is not compared.
* an overflow entry when its state is visible at parity *p*, ``entry.wide == w``, and
  ``(K & entry.mask) == entry.value`` over all 320 bits.

Visibility is the common rule: a valid entry is visible, a pending-add only when its tag equals *p*, a pending-delete
only when its tag differs from *p*, and an empty entry never.

Bank hash
^^^^^^^^^

The row read in bank *b* of group *g* is computed as follows.

#. Form the masked key ``M = K & mask(g)``.
#. Take the key bytes of ``M``, 20 bytes for a 160-bit key and 40 bytes for a 320-bit key. Byte 0 is the most
   significant byte (bits 159:152 or 319:312) and the last byte holds bits 7:0.
#. Compute CRC-32C over these bytes in order: initial value ``0xffffffff``, reflected polynomial ``0x82f63b78``, each
   byte XORed into the low 8 bits and shifted out least significant bit first, final inversion. This is the
   calculation of ``crc32c_key`` for EM keys, applied to the ACL byte count.
#. XOR the bank's seed and apply ``hash_mix``.
#. The row is bits 5:0 of the result.

A bank is read only when it is valid and its group is valid with the lookup's width. Other banks are not read, so
their errors never reach the lookup.

Answer
^^^^^^

The answer is the matching rule with the highest priority, and among rules of equal priority the one with the lower
rule ID. The banks and the overflow array compete on equal terms, and the group of a bank does not matter. Rule IDs
are unique among the rules visible to one lookup, so the answer is defined by priority and rule ID alone. If two
visible rules carry the same priority and the same rule ID, the hardware takes the lower bank and then the lower slot,
prefers any bank rule over an overflow entry, and takes the lower overflow index.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``acl_hit``
     - A rule matched.
   * - ``acl_err``
     - A row read by this lookup holds an uncorrectable slot. It is independent of ``acl_hit``.
   * - ``acl_overflow``
     - The winning rule is an overflow entry.
   * - ``acl_action``
     - Action word of the winning rule.
   * - ``acl_priority``
     - Priority of the winning rule.
   * - ``acl_rule_id``
     - Rule ID of the winning rule.

Without a hit, ``acl_overflow``, ``acl_action``, ``acl_priority`` and ``acl_rule_id`` are zero. A lookup whose
profile has ``acl_enable`` clear, and a lookup that entered during the init sweep, reads no bank, compares no
overflow entry and returns every field zero, ``acl_err`` included.

ACL memory errors
^^^^^^^^^^^^^^^^^

Every slot is its own SECDED word. A corrected slot takes part in the lookup with its corrected contents. An
uncorrectable slot is treated as empty and sets ``acl_err``, even when another rule of the same or another row wins.
The ECC counters count the slots that ACL lookups read: each lookup adds the number of corrected and of
uncorrectable slots in the rows it read (up to 128 slots per lookup). Maintenance reads and writes by the update
engine raise the ECC status flags and may be logged, but are not counted. The logged event names table ``TBL_ACL``,
the bank (0 to 31), the row (0 to 63) and the slot (0 to 3).

The overflow array is held in flops without ECC.

Overflow array
^^^^^^^^^^^^^^

An overflow entry carries the state, tag, width, priority, rule ID, action, value and mask of one rule. Entries never
move, so an entry keeps its index from insert to delete. The update engine writes whole entries. Settle and abort act
on all entries in one cycle: settle turns pending-add into valid and pending-delete into empty, abort turns
pending-add into empty and pending-delete into valid, and the tag is kept. A lookup reads every field of every entry
in the same cycle, so a later write, settle or abort never mixes into a lookup already past that cycle.

Pipeline
^^^^^^^^

The ACL answer is ready in stage 19 and joins the other answers in the resolver.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 4
     - Key and epoch parity from the key builder.
   * - 5
     - CRC of the masked key, one per group. Overflow request.
   * - 6
     - Seed and mix per bank, bank row request. Overflow compare and first pair pick.
   * - 7 to 10
     - Bank row read and ECC correction. Overflow priority tree.
   * - 10
     - Slot compares, first slot pair pick.
   * - 11 to 14
     - Best of the two rows of each lane, 16 lanes with banks 2\ *l* and 2\ *l* + 1 in lane *l*, then against the
       overflow winner.
   * - 15 to 19
     - Delay to the result register.

Every bank row and every overflow entry is read at a fixed stage, so the versioning rules hold as for the other
tables: between the commit and the settle every in-flight lookup of the old epoch leaves the pipe first.

Checking ACL answers
^^^^^^^^^^^^^^^^^^^^

A reference model of the ACL answer needs:

* the committed rules with state, tag, width, priority, rule ID, action, value and mask, where a bank rule's mask is
  its group's mask,
* the epoch parity of each lookup,
* the hash above, to know which rows a lookup reads, and the location of every uncorrectable slot, to predict
  ``acl_err`` and to drop the rules in those slots,
* the rule above for ties.

A priority-ordered linear scan over all visible rules then gives the answer. The model does not need the bank or slot
of a rule except for uncorrectable slots.

Action record
~~~~~~~~~~~~~

``res_record`` is a packed structure of 184 bits. The merged decision sits at the most significant end, followed by
the answers of the three tables.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Bits
     - Meaning
   * - ``decision``
     - 183:182
     - 0 forward, 1 drop, 2 trap. See `Result merge`_.
   * - ``copy_cpu``
     - 181
     - Copy to the CPU, from the winning ACL rule. Zero without an ACL hit.
   * - ``class_value``
     - 180:176
     - Traffic class, from the winning ACL rule. Zero without an ACL hit.
   * - ``fwd_source``
     - 175:173
     - Origin of ``fwd_result``: 0 none, 1 EM, 2 LPM route, 3 L2 pivot default, 4 L1 default, 5 VRF default,
       6 ACL redirect.
   * - ``fwd_result``
     - 172:149
     - Forwarding result: the EM result, or a next-hop index in bits 15:0 with bits 23:16 zero. Zero when
       ``fwd_source`` is 0.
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
     - Next-hop index, zero on a miss.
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
     - Action word of the winning rule, zero on a miss.
   * - ``acl_priority``
     - 47:32
     - Priority of the winning rule, zero on a miss.
   * - ``acl_rule_id``
     - 31:16
     - Rule ID of the winning rule, zero on a miss.
   * - ``range_hits``
     - 15:0
     - Range-checker bits of this lookup, computed for every lookup whatever ``acl_enable``.

``*_valid`` follows the profile's enable bit, also for a vector with ``init_miss``. ``*_hit``, ``*_err`` and the
result fields of a table are zero when the profile does not enable its lookup and when ``init_miss`` is set, and the
result fields are zero on a miss. A table whose lookup read an uncorrectable word has already answered a miss for that
word and set its ``*_err`` flag, and the merge takes the answers as they are. A vector can therefore be forwarded
by LPM while ``em_err`` is set.

Result merge
~~~~~~~~~~~~

The merge combines the three answers into ``decision``, ``copy_cpu``, ``class_value``, ``fwd_source`` and
``fwd_result``. Two profile bits steer it: ``res_em_first`` (bit 959) and ``res_em_fallback`` (bit 958). A table
counts as hit below only when the profile enables it, so a disabled table never contributes.

First the forwarding result is chosen from the EM and LPM answers:

.. list-table::
   :header-rows: 1
   :widths: 22 22 14 16 26

   * - EM lookup
     - LPM lookup
     - ``res_em_first``
     - ``res_em_fallback``
     - Forwarding result
   * - hit
     - hit
     - 1
     - any
     - EM
   * - hit
     - hit
     - 0
     - any
     - LPM
   * - hit
     - miss or disabled
     - any
     - any
     - EM
   * - miss
     - hit
     - any
     - 1
     - LPM
   * - miss
     - hit
     - any
     - 0
     - none
   * - disabled
     - hit
     - any
     - any
     - LPM
   * - miss or disabled
     - miss or disabled
     - any
     - any
     - none

An EM result is returned as ``fwd_result`` with ``fwd_source`` 1. An LPM result is the next hop in bits 15:0, and
``fwd_source`` follows ``lpm_source``: route 2, L2 pivot default 3, L1 default 4, VRF default 5.

Then the action word of the winning ACL rule is applied. Its fields are ``disp`` (bits 23:22), ``copy_cpu`` (bit 21),
``class`` (bits 20:16) and ``nexthop`` (bits 15:0).

.. list-table::
   :header-rows: 1
   :widths: 20 30 30 20

   * - ACL answer
     - ``decision``
     - ``fwd_source``, ``fwd_result``
     - ``copy_cpu``, ``class_value``
   * - miss or disabled
     - forward with a forwarding result, else drop
     - forwarding result
     - 0
   * - ``disp`` 0, permit
     - forward with a forwarding result, else drop
     - forwarding result
     - from the rule
   * - ``disp`` 1, deny
     - drop
     - forwarding result
     - from the rule
   * - ``disp`` 2, redirect
     - forward
     - 6, ``nexthop`` in bits 15:0
     - from the rule
   * - ``disp`` 3, trap
     - trap
     - forwarding result
     - from the rule

A vector with ``init_miss`` is dropped, and its ``copy_cpu``, ``class_value``, ``fwd_source`` and ``fwd_result`` are
zero.

Every result with ``lpm_hit`` counts in ``LPM_HITS`` and every result with ``acl_hit`` in ``ACL_HITS``, in the cycle
of its ``res_valid``.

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
changed, so afterwards every bucket holds what it held before the command. The entries put back come from the
chain's own copy of each displaced entry, so a slot that the chain wrote and that reads uncorrectable during the
rollback is restored like any other, and the insert answers as after any rollback.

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
copy. The hit and age bits of a moved entry follow it, as stated in `Hit and age bits`_.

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
nothing and leaves ``EPOCH`` and ``EM_COUNT`` unchanged. The hit and age bits of an entry are copied to its new slots
when the copy is written and merged again when the old slots are emptied, so a rehash changes neither the hit bit nor
the age of an entry.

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

ALPM tables
-----------

LPM commands
~~~~~~~~~~~~

A route is a VRF, a family (IPv4 or IPv6/64), an address prefix of length 0 to 32 (IPv4) or 0 to 64 (IPv6) and a
16-bit next hop. Address bits below the prefix length are ignored. A route of length 0 is the default route of its
VRF and family and is kept in the VRF default table. Every other route is kept in an L3 bucket.

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 68

   * - Command
     - Code
     - Beats
     - Format
   * - ``LPM_INSERT``
     - 0x20
     - 3
     - ``flags[0]`` IPv6, ``arg[15:0]`` next hop, ``arg[22:16]`` prefix length. Beat 1 is {52 zero bits, VRF}, and
       a set bit among the 52 makes the command ``BAD_COMMAND``. Beat 2 is the address, an IPv4 address in bits
       31:0 (bits 63:32 are ignored) and an IPv6/64 address in bits 63:0.
   * - ``LPM_DELETE``
     - 0x21
     - 3
     - As ``LPM_INSERT``. The next hop is ignored.
   * - ``SET_SPLIT``
     - 0x41
     - 1
     - ``arg[12:0]`` split row, 0 to 6,144.

``LPM_INSERT`` of a route that is not in the table adds it. ``LPM_INSERT`` of a route that is already there with
another next hop modifies it, and a lookup sees either the old or the new next hop, never neither. An insert that
repeats a route with the same next hop changes nothing and is answered ``OK`` without a commit. ``LPM_DELETE``
removes the route, or answers ``NOT_FOUND``. A prefix length above the family's width is answered
``UNSUPPORTED_MASK``. Within a transaction, every command sees the changes of the commands before it, so a route
inserted earlier in the transaction can be modified or deleted again before the commit.

A command reads the L2 rows of the L1 entry that covers the route, the route's L3 bucket and, for length 0, the VRF
default word. If one of the words it reads is uncorrectable, it fails with ``UNCORRECTABLE``. Failure codes are
checked in the order ``BAD_COMMAND``, ``UNSUPPORTED_MASK``, ``UNCORRECTABLE``, ``NOT_FOUND``, ``TABLE_FULL``,
``TXN_TOO_LARGE``, and a failed command changes nothing. The engine plans the whole command on registered copies of
the rows it read and checks every row, bucket, L1 entry and log row it needs before the first write.

Each command adds at most two rows to the transaction log: one for the VRF default word, or one L3 row for an IPv4
bucket and two for an IPv6 bucket. A row already holding a pending change of the open transaction is not added
again. A command that needs more rows than the log has free fails with ``TXN_TOO_LARGE``. Bucket splits and merges,
entry splits and L1 default changes add no log row, because their rows and buckets are reached only through the
next version of an L1 entry or through a new L1 entry.

Route placement
^^^^^^^^^^^^^^^

The placement follows the allocation policy (``doc/alpm_policy.rst``). A route lives in the bucket of the longest
pivot covering it among the pivots of the longest L1 entry covering it. The first route of a family that no L1 entry
covers creates an L1 entry of key length 0, which spans every VRF. Under an entry shorter than 12 bits, the first
route of a VRF adds the VRF's pivot (key length 12) with a new bucket. An entry of 12 bits or more keeps a root pivot
equal to its key. A route goes to the bucket of its pivot and takes a free slot there as a pending add. A modified
route takes a second slot of its bucket until the commit settles, and a deleted route stays in its slot as a pending
delete. A pivot without a bucket (an emptied root) takes a new bucket for its next route.

An insert that finds its bucket without a free slot splits the bucket. The heavy-path walk of the policy runs over
the live routes of the bucket and the new route from the pivot, one key bit per cycle, and the winning node becomes
a new pivot. Its routes are written to a new bucket, and the remaining routes to a second new bucket that the pivot
takes in place of the old one. Both buckets hold their routes as committed routes packed from slot 0, and the old
bucket is freed when the transaction settles. A bucket that the open transaction took is rewritten in place instead
of copied. When the live routes and the new route fit in 16 slots, because pending deletes hold the remaining
slots, the bucket is rewritten without a split.

A new pivot of a split goes to the lowest free slot of the row holding the split pivot. A VRF pivot, or a split
pivot whose row is full, takes the lowest free slot of the entry's row in the lowest bank that has one. When every
row of the entry is full, the entry takes a new row in the bank with the most free rows among the banks it does not
use yet, the lower bank on a tie. An insert never leaves a bank with fewer than 8 free rows.

Entry split
^^^^^^^^^^^

When the new pivot of an insert finds no slot and the entry cannot grow, because it holds four rows or no bank keeps
the reserve, the entry is split and the insert starts again on the split entries. The heavy-path walk runs over the
pivot keys of the entry from its L1 key, one key bit per cycle with 64 prefix compares and a population count, and
counts a pivot equal to a node as under it. A node is a candidate when it is shorter than 12 bits or equal to a pivot
key, and when both it and the rest of the entry hold 1 to 63 pivots. The candidate closest to half of the pivots
wins, the shorter one on a tie.

The winning node becomes the key of a new L1 entry, taken at the lowest free L1 index. The pivots at or under the
node move to the new entry with their buckets, so no L3 row is written, and the pivot equal to the node becomes the
new entry's root. The remaining pivots are packed into new rows of the old entry and the moved pivots into new rows
of the new entry, 16 to a row in ascending order of their old bank and slot. The banks of each pack are chosen one
at a time with the rule for a new row, the old entry's first, and every old row of the entry is freed (after settle
when the last commit made it visible, at once otherwise). The old entry's next version and the new entry, which is
pending until the commit, are written in two rounds, one L1 write and up to four L2 row writes each.

The split is checked before its first write. It needs a winning node, a free L1 entry, the rows of both packs with
the reserve kept in every bank, and a bank for one more row when the entry that will receive the insert's pivot is
packed into full rows. An insert that would still fail after the split for a bucket or log row fails before it,
so a failed insert leaves the entries unchanged. An insert splits at most one entry.

An insert can still fail after the split when a word it reads as it starts again is uncorrectable, in a row the split
has just written or in the route's bucket. It then takes the split back before it answers ``UNCORRECTABLE``. Both L1
entries are written back as they were (the new entry empty), the old entry keeps its rows with the words they held,
and the rows of both packs are freed at once. Outside a transaction these rows are written empty before the answer,
inside one by the settle or abort that ends the transaction.

Delete
^^^^^^

A delete that removes the last live route of a bucket frees the bucket and removes its pivot. The root pivot of an
entry of 12 bits or more keeps its slot and loses only its bucket. A row left without pivots is given back, and an
entry shorter than 12 bits left without pivots is freed. Buckets and rows that the last commit made visible are
freed when the transaction settles, and those first taken in the open transaction are freed at once. When a delete
must copy a committed row into a bank that has no free row, it fails with ``TXN_TOO_LARGE``.

A delete that leaves live routes in its bucket tries a bucket merge. The anchor of the route's pivot is the longest
shorter pivot of the same entry that covers it. When the anchor has a bucket and the routes left and the live routes
of the anchor's bucket number at most 16, they are written together as committed routes into a new bucket of the
anchor, or into the anchor's bucket in place when the open transaction took it, and the route's pivot is removed.
The deleted route is left out of the merged bucket instead of being marked, so the merge adds no log row. The old
buckets are freed when the transaction settles. A merge that finds no free bucket, or whose row copies would leave a
bank with fewer than 8 free rows, is dropped and the delete proceeds without it, so a delete never fails for a
merge. A merge reads the anchor's bucket after the route's bucket, and a dropped merge reads the route's bucket
again.

After every delete whose entry is still in use and has a key of at least one bit, the engine tries an entry
merge. The parent of the entry is the longest shorter L1 entry covering its key, found with the L1 search. The
engine reads the entry's rows as the delete left them and then the parent's rows. When the parent's pivots and the
entry's pivots number at most 48 together, not counting the entry's root without a bucket, the parent's pivots
followed by the entry's are packed into new rows of the parent (banks chosen with the rule for a new row, the
reserve kept), the parent's next version points to them and the entry is freed. A moved pivot without a default
takes the entry's L1 default when that route is not shorter than the parent's key. When the merge does not apply,
an entry left with no route (only its root without a bucket) is freed on its own. Every old row of both entries is
freed, after settle when the last commit made it visible. A merge that finds no room is skipped, so a delete never
fails for it. A freed entry that the last commit made visible stays pending until the commit, and its index is free
again after settle.

A new bucket is taken at the lowest free L3 row of its family, in half 0 before half 1 for IPv4. The second new
bucket of a split is taken at the highest free row, in half 1 before half 0 for IPv4. An IPv6 bucket takes both
halves of its row. Rows, buckets and L1 entries taken by an aborted transaction are freed by the abort.

An L2 row or L3 bucket that is freed keeps its old words until the transaction ends. The settle or abort that ends
it then writes every row and bucket freed during the transaction empty (all words zero, one row write each, on the
maintenance ports), and it is not complete until these writes are done. The next command therefore finds every free
row and bucket empty, and an audit of L2 or L3 counts exactly the pivots and routes that lookups can reach. A row
or bucket that a later command of the same transaction takes again is written whole by that command and is not
cleared.

Defaults
^^^^^^^^

A pivot carries the longest route of its entry that is shorter than the pivot and covers it, as a next hop and a key
length (``def_valid``, ``def_len``, ``def_nexthop`` in ``kc_lpm_pivot_t``). An L1 entry of 12 bits or more carries
the longest route shorter than its key that covers the key (the same fields in ``kc_lpm_l1_ver_t``), and an entry
shorter than 12 bits carries none. A lookup whose bucket holds no matching route answers with the pivot's default
(``lpm_source`` 2), else with the L1 entry's default (``lpm_source`` 3), else with the VRF default. The field
``def_len`` holds the default's key length, 12 plus the prefix length, and lookups ignore it. The engine keeps the
defaults as follows:

* An inserted or modified route *R* becomes the default of every pivot of its entry and every L1 entry of its family
  that *R* covers, that is longer than *R*, and whose default is absent or not longer than *R*.
* When *R* is deleted, every pivot and L1 entry whose default is *R* takes the longest live route of *R*'s bucket
  that covers *R* and is shorter than it, else the default of *R*'s pivot, else the L1 default of *R*'s entry.
* The new pivot of a split takes the longest of the split routes that covers it and is shorter than it, else the
  default of the split pivot.
* The new entry of an entry split takes the default of the pivot at its key, else the old entry's L1 default, and
  none when its key is shorter than 12 bits. A moved pivot whose default is shorter than the new key loses it.

A bucket merge or the removal of an emptied pivot changes no other default. The pivot defaults are part of the rows
the command writes. The L1 defaults are changed by a sweep that compares every L1 entry with the route in one cycle
and then rewrites the matching entries one per cycle through the L1 write port, the open version of a committed
entry and the current version of a pending one. Both become visible with the commit.

IPv4/IPv6 split
^^^^^^^^^^^^^^^

L3 rows below the split row hold two IPv4 buckets each, one per half, and rows at or above it hold one IPv6 bucket.
The split is 6,144 after reset, so every row holds IPv4 buckets and an IPv6 insert that needs a bucket fails with
``TABLE_FULL`` until ``SET_SPLIT`` lowers it. ``SET_SPLIT`` with a value above 6,144 is answered ``BAD_COMMAND``.
Lookups address buckets by number and never read the split.

The rows from the lower to the higher of the old and the new split change family. They leave IPv4 when the split
goes down and IPv6 when it goes up, and that family is the one evacuated. When every bucket of those rows is free,
the split moves at once, without a commit. A bucket counts as used from the command that takes it until the settle
or abort that frees it. When a live bucket is in the way and no transaction is open, the engine moves the live
buckets out of those rows in two passes over the L1 entries of the evacuated family, in index order.

1. The check pass reads the L2 rows of each entry's current version and marks every pivot whose bucket lies in the
   rows that change family. It reads every marked bucket and writes nothing.
2. The command fails with ``TABLE_FULL`` when the marked buckets outnumber the free buckets of the family beyond
   the new split (free halves of rows below it for IPv4, rows at or above it with both halves free for IPv6), or
   when an L2 bank has fewer free rows than the entries with a marked pivot in that bank. It fails with
   ``UNCORRECTABLE`` when a pivot of a row it read, or a slot of a marked bucket, is uncorrectable. When both apply
   the code is ``UNCORRECTABLE``, because every marked bucket is read before the free buckets are counted. A
   ``SET_SPLIT`` that fails here writes nothing and leaves the split as it was.
3. The move pass takes the marked pivots of each entry in order of bank and slot. Each marked bucket is copied
   unchanged into the lowest free bucket of its family beyond the new split (lowest row, then half 0 before half 1
   for IPv4). Every L2 row that holds a marked pivot is copied to the lowest free row of its bank with those pivots
   naming their new buckets, and the entry's next version, tagged with the next epoch's parity, points to the new
   rows. The current version, its rows and the old buckets are not written. A pivot or bucket slot that the move
   pass reads as uncorrectable is never copied. The move pass then stops, clears the next versions it wrote and frees
   the rows and buckets it took, and the command fails with ``UNCORRECTABLE`` with no commit, so lookups, the tables
   and the split are as before.
4. The command is then committed like any table command outside a transaction. Lookups of the new epoch read the
   copies and lookups of the old epoch the originals, which hold the same routes. The settle makes the next
   versions current and frees the old rows and buckets, and only then does the split move (``LPM_SPLIT``).

The outcome can be checked from the receipt alone.

.. list-table::
   :header-rows: 1
   :widths: 44 16 20 20

   * - Case
     - Code
     - Receipt epoch
     - Split
   * - Every bucket of the rows that change family is free.
     - ``OK``
     - Committed epoch
     - Moved at once
   * - Live buckets moved, no transaction open.
     - ``OK``
     - Committed epoch + 1
     - Moved at the settle
   * - Too few free buckets beyond the new split, or too few free L2 rows.
     - ``TABLE_FULL``
     - Committed epoch
     - Unchanged
   * - A live bucket in the way while a transaction is open.
     - ``TABLE_FULL``
     - Committed epoch
     - Unchanged
   * - An uncorrectable pivot or bucket slot read by the check pass or the move pass.
     - ``UNCORRECTABLE``
     - Committed epoch
     - Unchanged

Inside an open transaction the split moves only over free rows, because the moved pivots become visible through a
commit of their own and the open transaction's pending changes would be committed with them. ``SET_SPLIT`` is never
part of the open transaction and is not undone by an abort. A move changes no route, so every lookup, before,
during and after it, must equal the table of its epoch. Which buckets and rows the copies take depends on
placement, so a reference model that does not track placement takes the code and the epoch from the receipt.

Limits
^^^^^^

A bucket merge into an anchor without a bucket (an emptied root) is not made, where the policy would hand the bucket
to the anchor as it is. The hand-over would save no L3 bucket, because the anchor holds none, and would free only the
pivot slot of the route's pivot. The allocation model without it reaches the same route count on every set of the
policy, so the engine leaves the route's pivot and bucket in place. The entry split, the entry merge and the packing
of their rows are planned in one cycle each, which is not yet timed for 400 MHz.

Fill
^^^^

The unit testbench's fill mode (plusarg ``+fill``) inserts the IPv4 mix set of the allocation model (one VRF,
seed 101) in transactions of 64 inserts until the first failure, which must be ``TABLE_FULL``, and then checks a
sample of lookups against a linear scan of the filled table. The run fails below 85% of the nominal 131,072 routes.
The engine takes 135,896 routes (103.7% of nominal) before the first ``TABLE_FULL``, against 135,923 for the
allocation model inserting one route per transaction, and every sampled lookup matches. The run takes about an hour
of simulation.

ACL tables
----------

The ACL holds rules of 160 or 320 bits. A rule has a width, a value, a mask, a 16-bit priority, a 16-bit rule ID
and a 24-bit action. It matches a lookup key of its width when the key and the value agree in every bit that the
mask sets. The bits of the value outside the mask are not stored. The lookup answer is the matching rule with the
highest priority, the lower rule ID on equal priorities.

Rules are kept in two places:

* 32 banks of 64 rows of four slots, 8,192 slots in all. A slot holds a rule without its mask.
* An overflow array of 256 entries, numbered 0 to 255. An entry holds a rule with its mask, and never moves.

Banks are assigned to mask groups. There are 16 groups, numbered 0 to 15. A valid group has a width, a mask and at
least one bank, and a bank belongs to at most one group. A rule belongs to a group when the group is valid and has
the rule's width and mask. Such a rule is placed in a row of one of the group's banks, or in the overflow array when
those rows are full. A rule that belongs to no group is placed in the overflow array. After reset no group is valid
and no bank is assigned.

Row hash
~~~~~~~~

Every bank has a 32-bit seed. The row of a rule in bank *b* is computed from its masked value (value AND mask) as
follows.

1. *c* = CRC-32C of the masked value, 20 bytes for a 160-bit rule and 40 bytes for a 320-bit rule. Byte 0 is the
   most significant byte (bits 159:152 or bits 319:312), and bytes are taken in order 0, 1, 2 and so on. The CRC is
   the one of `Hash function`_.
2. *m* = mix(*c* XOR seed of bank *b*), where mix is steps 3 and 4 of `Hash function`_ (nibble table, then
   *y* XOR rotl(*y*, 7) XOR rotl(*y*, 19)).
3. row = *m*\ [5:0].

A lookup key is hashed in the same way after it is masked with the group's mask, so a rule of the group can only
be met in the row that its value hashes to.

The seed of a bank is set when ``ACL_GROUP`` gives the bank to a group. The command carries a base seed *s*, and
bank *b* of the command's bank mask gets the seed mix(*s* XOR (*b* × 0x9E3779B9 modulo 2\ :sup:`32`)). Banks of one
group therefore have different seeds for any base seed, and two groups given the same base seed still have
different seeds in every bank.

Rule identity
~~~~~~~~~~~~~

A rule is identified by its width, its mask, its masked value and its rule ID. Priority and action are not part of
the identity, so ``ACL_INSERT`` of a rule already present changes its priority and action. Two rules with the same
match and different rule IDs are two rules.

The block does not check that a rule ID is unique among rules with different matches, because that would take a
search of every slot. Such rules are kept as separate rules. When two of them match a key with equal priority, the
answer can be either one, so software must keep rule IDs unique if the answer's rule ID is to name one rule.

Rule states
~~~~~~~~~~~

Every slot and overflow entry is empty, valid, pending-add or pending-delete, as for every table (see
`Transactions and versions`_). Within the open transaction, a command sees the table as the transaction has made it
so far:

* A rule is present when it is valid or pending-add. A pending-delete rule is absent.
* A slot or an overflow entry is free when it is empty and, for a slot, its word is not uncorrectable. A pending
  slot of either kind is not free, so no command of the transaction reuses it before the commit.

Rule placement
~~~~~~~~~~~~~~

A new copy of a rule is placed by this rule:

1. When the rule belongs to a group, each bank of the group gives one candidate row, by the row hash. The candidate
   row with the most free slots is taken, the lowest bank number on a tie, and the copy goes to its lowest free
   slot.
2. When the rule belongs to no group, or none of its candidate rows has a free slot, the copy goes to the
   lowest-numbered free overflow entry.
3. When the overflow array has no free entry either, the command fails: with ``TABLE_FULL`` when the rule belongs
   to a group, with ``UNSUPPORTED_MASK`` when it does not.

The record field ``acl_overflow`` of a lookup whose winning rule was placed in the overflow array is set. Rules never
move once placed, so a model that applies this rule to every command can tell for each rule whether it is in the
overflow array.

ACL commands
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 66

   * - Command
     - Opcode
     - Beats
     - Format
   * - ``ACL_INSERT``
     - 0x30
     - 8 or 12
     - ``flags[0]`` wide, ``arg[15:0]`` rule ID, ``arg[31:16]`` priority. Beat 1 is {40 zero bits, action}. Then
       the value and then the mask, each in 3 beats for a 160-bit rule (bits 63:0, bits 127:64,
       {32 zero bits, bits 159:128}) or 5 beats for a 320-bit rule (bits 63:0, 127:64, 191:128, 255:192,
       319:256).
   * - ``ACL_DELETE``
     - 0x31
     - 8 or 12
     - As ``ACL_INSERT``. Priority and action are ignored.
   * - ``ACL_GROUP``
     - 0x32
     - 5 or 7
     - ``flags[0]`` wide, ``arg[3:0]`` group. Beat 1 is {bank mask, base seed}, the bank mask in bits 63:32 with
       bit *b* for bank *b*. Then the mask in 3 or 5 beats, as for ``ACL_INSERT``.

Other flag bits and ``arg[31:4]`` of ``ACL_GROUP`` are ignored. A command is malformed, and answered
``BAD_COMMAND``, when it has the wrong number of beats for its width or when a zero bit of beat 1 of ``ACL_INSERT``
or ``ACL_DELETE``, or of the last value or mask beat of a 160-bit command, is set.

``ACL_INSERT`` acts on the table as the open transaction sees it:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Table holds the rule
     - Outcome
   * - No
     - A new copy is placed as pending-add.
   * - Valid, with the same priority and action
     - ``OK``. Nothing is written, and the command needs no commit.
   * - Valid, with another priority or action
     - Modify. A new copy with the new priority and action is placed, and the old copy becomes pending-delete, in
       one command. The old copy's slot is not free while the new copy is placed, so a modify can fail with
       ``TABLE_FULL`` or ``UNSUPPORTED_MASK`` and then changes nothing.
   * - Pending-add of the open transaction
     - The pending-add is rewritten in place with the new priority and action. It stays invisible until the commit.

``ACL_DELETE`` of a valid rule makes it pending-delete. ``ACL_DELETE`` of a pending-add of the open transaction
empties its slot or entry, so an insert and a delete of one rule in one transaction leave the table as it was. A
delete of a rule that is not present is answered ``NOT_FOUND``.

``ACL_GROUP`` sets group *g* to the command's width and mask, takes away the banks that *g* had, and gives it the
banks of the bank mask with their seeds. A bank mask of 0 makes the group invalid. The command is answered
``BAD_COMMAND`` and changes nothing when:

* a bank of the bank mask belongs to another group,
* a bank of the bank mask, or a bank that *g* has, holds a rule in any state, or
* the bank mask is not 0 and another valid group has the same width and mask.

A bank holds a rule from the write of a pending-add into it until that slot is emptied by a delete, a settle or an
abort. A slot that has become uncorrectable still counts, until an audit that scrubs the ACL table clears it. ``ACL_GROUP`` changes only banks that hold no rule, so it
never changes a lookup answer. It takes effect when it is answered, needs no commit, does not raise the epoch and is
not undone by ``ABORT``.

Receipt codes
~~~~~~~~~~~~~

When more than one failure applies, the first in this order is reported. Every failure changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Code
     - ACL commands
   * - ``BAD_COMMAND``
     - Malformed, or an ``ACL_GROUP`` that is refused.
   * - ``UNCORRECTABLE``
     - A slot of one of the rule's candidate rows is uncorrectable, whatever its use by the command. Rules that belong
       to no group read no row and never fail in this way.
   * - ``NOT_FOUND``
     - ``ACL_DELETE`` of a rule that is not present.
   * - ``TABLE_FULL``
     - The rule belongs to a group, and its candidate rows and the overflow array have no free place.
   * - ``UNSUPPORTED_MASK``
     - The rule belongs to no group and the overflow array has no free entry.
   * - ``TXN_TOO_LARGE``
     - The rows that the command must log exceed the free rows of the transaction log.

Row writes and the log
~~~~~~~~~~~~~~~~~~~~~~

A command writes at most two rows, in different banks, and at most two overflow entries. The row of the new copy and
the row of the old copy of a modify are always different banks or the same row, which is then written once. Every
row that receives a new pending slot is logged, one log row per bank row, so an ``ACL_INSERT`` logs at most two rows
and an ``ACL_DELETE`` at most one. A rewrite in place or an emptied pending-add logs nothing, because the row was
logged by the command that wrote the pending-add. Overflow entries are not logged. They settle and abort together at
the end of the transaction.

Settle and abort rewrite every pending slot of a logged row in one row write: settle turns pending-add into valid and
pending-delete into empty, abort does the reverse. Uncorrectable slots are left as they are. A row logged twice in
one transaction is rewritten once and then found settled. With error injection armed for the ACL table, the first of
a command's row writes in bank order takes the injection.

Bank assignment and capacity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software gives banks to its groups before it inserts rules, in proportion to the number of rules *r*\ :sub:`g` that
it plans for each group *g*. Every group gets one bank first. Each of the remaining banks then goes, one at a time,
to the group with the highest *r*\ :sub:`g` / *n*\ :sub:`g`, where *n*\ :sub:`g` is the number of banks it has so
far, the lowest group on a tie. Which bank numbers a group gets does not matter. With *G* groups, this rule gives no
group more than 4,096 / (33 − *G*) planned rules per bank when 4,096 rules are planned, so at most 240 per bank
(94% of its slots) with 16 groups.

With banks assigned by this rule, the ACL holds 4,096 rules for any division into 1 to 16 groups. The table below
gives, for the project's layouts, the overflow entries in use after 4,096 rules and the number of rules placed at the
first failure, when rules beyond 4,096 are added in the layout's proportions. It is measured by
``make acl-placement``, which runs 10 rule sets for each of six variants of every layout (160-bit, 320-bit and mixed
widths, each with random values and with runs of consecutive values in the lowest mask bits), and fails when a rule
set misses 4,096 rules. The figures are the worst over the 60 rule sets of each line.

.. list-table::
   :header-rows: 1
   :widths: 34 26 16 24

   * - Layout (rules per group)
     - Banks (groups × banks)
     - Overflow in use at 4,096
     - Rules at first failure
   * - 1 group of 4,096
     - 1 × 32
     - 0
     - 8,445
   * - 2 groups of 2,048
     - 2 × 16
     - 0
     - 8,426
   * - 4 groups of 1,024
     - 4 × 8
     - 0
     - 8,351
   * - 8 groups of 512
     - 8 × 4
     - 0
     - 8,132
   * - 16 groups of 256
     - 16 × 2
     - 1
     - 7,283
   * - 15 of 200, 1 of 1,096
     - 1 × 6, 11 × 2, 4 × 1
     - 117
     - 5,436
   * - 2,048, 1,024, ..., 2, 1, 1 (13 groups)
     - 1 × 12, 1 × 6, 1 × 3, 1 × 2, 9 × 1
     - 9
     - 6,314
   * - 15 of 1, 1 of 4,081
     - 1 × 17, 15 × 1
     - 0
     - 4,621
   * - 15 of 241, 1 of 481
     - 16 × 2
     - 31
     - 6,160
   * - 12 random divisions into 16 groups
     - from 1 × 4, 3 × 3, 7 × 2, 5 × 1 to 2 × 5, 2 × 4, 2 × 2, 10 × 1
     - 49
     - 6,037

The same target also tries every layout of *k* groups of *s* rules and one group of the rest, for *k* from 1 to 15
and *s* from 16 to 512 in steps of 16 (160-bit rules, one random rule set each). None misses 4,096 rules, and the
most overflow entries in use is 102 (15 groups of 176 and one of 1,456).

Single-bank groups fill the overflow array most, because a group with one bank is a one-choice table. The most loaded
of them (15 groups of 200 rules with four groups left on one bank at 78% of its slots) uses less than half of the
overflow array.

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
     - Opens a transaction, ``flags[0]`` all-or-nothing. Other flag bits and ``arg`` are ignored.
   * - ``COMMIT``
     - 0x02
     - 1
     - Commits the open transaction. ``flags`` and ``arg`` are ignored.
   * - ``ABORT``
     - 0x03
     - 1
     - Aborts the open transaction. ``flags`` and ``arg`` are ignored.
   * - ``LPM_INSERT``, ``LPM_DELETE``
     - 0x20, 0x21
     - 3
     - ``flags[0]`` IPv6, ``arg[15:0]`` next hop, ``arg[22:16]`` prefix length; beat 1 is {52 zero bits, VRF};
       beat 2 is the address (IPv4 in bits 31:0). See `ALPM tables`_.
   * - ``ACL_INSERT``, ``ACL_DELETE``
     - 0x30, 0x31
     - 8 or 12
     - ``flags[0]`` wide, ``arg[15:0]`` rule ID, ``arg[31:16]`` priority. See `ACL commands`_.
   * - ``ACL_GROUP``
     - 0x32
     - 5 or 7
     - ``flags[0]`` wide, ``arg[3:0]`` group. See `ACL commands`_.
   * - ``REHASH``
     - 0x40
     - 1
     - ``flags[0]`` way (0 for A, 1 for B), ``arg`` the new seed. Other flag bits are ignored. See `Rehash`_.
   * - ``SET_SPLIT``
     - 0x41
     - 1
     - ``arg[12:0]`` the new split row. See `ALPM tables`_.
   * - ``AUDIT``
     - 0x42
     - 2
     - ``flags[0]`` check only, ``arg[3:0]`` the table, beat 1 the row range. See `Audit`_.

A command is malformed when its opcode is not one listed as built, when it has fewer or more beats than its opcode
and flags require, or when a zero-padding bit of a key beat is set. A ``BEGIN``, ``COMMIT`` or ``ABORT`` of more than
one beat is malformed. A malformed command changes nothing and is
answered with ``BAD_COMMAND``, carrying the opcode and cookie of its beat 0. When a command has more beats than
required, the block discards beats up to and including the next ``tlast`` and answers that whole run with one
``BAD_COMMAND`` receipt. A command whose ``tlast`` comes early is answered at that ``tlast``. Commands not built in the
current release are answered with ``BAD_COMMAND``. A malformed command can be answered as soon as it is known to be
malformed, before the rest of its beats have arrived.

Commands run one at a time, in arrival order. The command queue holds 64 beats, and ``s_axis_cmd_tready`` falls when
it is full.

Receipts
--------

Every command, malformed or not, gets exactly one receipt, and receipts leave in command order. A rehash and the aging
scan also send notices, which are receipts of their own (see `Receipts of a rehash`_ and `Aged deletes`_). A receipt
starts with a header beat:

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
     - Zero, except in a rehash or ``AGED`` notice.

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

Receipts of more than one beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A receipt starts with the header beat (``kc_rcpt_hdr_t``) and can carry up to three more beats. ``tlast`` is high
on the last beat of a receipt and low on every other beat, so a one-beat receipt has ``tlast`` high on its header.
The number of beats follows from the header alone:

.. list-table::
   :header-rows: 1

   * - Receipt
     - Beats
     - Contents after the header
   * - ``AUDIT`` answered ``OK``
     - 2
     - the audit result
   * - ``AGED`` notice, ``info`` bit 0 clear (72-bit key)
     - 3
     - key bits 63:0, then key bits 71:64 in the low byte
   * - ``AGED`` notice, ``info`` bit 0 set (144-bit key)
     - 4
     - key bits 63:0, 127:64, then 143:128 in the low 16 bits
   * - every other receipt and notice
     - 1
     - none

A malformed command that carries opcode 0x50 is answered with a one-beat ``BAD_COMMAND`` receipt that echoes the
opcode. Only an ``AGED`` receipt with code ``OK`` has key beats.

The block offers the header only when the receipt queue has room for every beat of the receipt. The beats then
follow one another in order, and no other receipt or notice is placed between them. A receipt is counted once, in
``RECEIPTS`` by the code of its header, when its last beat enters the receipt queue.

Receipts leave in the order in which the block finished the work they report. A notice (``REHASH`` or ``AGED``)
leaves before the receipt of every command that starts after it. Because an aged entry is removed only while the
block is idle and no transaction is open, an ``AGED`` notice never falls inside a transaction and never between the
beats of another receipt. An ``AUDIT`` receipt follows every ``AGED`` notice of a delete finished before the audit
started, and the audit sees the table after those deletes.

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

The committed epoch is a 16-bit register, 0 after reset, read as ``EPOCH``. It wraps from 0xFFFF to 0. Table
changes are grouped in transactions. A transaction is opened by ``BEGIN``, collects the changes of the commands that
follow it, and ends with ``COMMIT`` or ``ABORT``. A table command sent while no transaction is open is a transaction
of its own, which is committed as soon as the command has been applied.

A command that changes a table writes its changes as pending entries. A pending entry is invisible to every lookup
stamped with the committed epoch, and visible to the later commands of its own transaction. Every table command
applies completely or changes nothing, and gets its own receipt with its own code. The epoch does not move while a
transaction is open, so every receipt of the transaction up to its ``COMMIT`` carries the committed epoch.

A transaction is changed when one of its commands wrote to a table, even if a later command of the same transaction
undid the write. Commands that fail, an ``EM_INSERT`` that repeats an entry exactly, ``ACL_GROUP`` and a
``SET_SPLIT`` that moves the split at once write to no table.

Commit
~~~~~~

The commit of a changed transaction proceeds as follows:

1. The epoch increments by one, at one clock edge. Lookups accepted from the next cycle on are stamped with the new
   epoch and see every change of the transaction. Lookups stamped earlier never see any of it.
2. The block waits until no lookup stamped with the old epoch is left in the pipe (22 cycles).
3. The pending entries are turned into plain ones. This is invisible at the ports.
4. The receipt is sent with code ``OK`` and the new epoch.

The commit of a transaction that is not changed is answered ``OK`` and leaves the epoch as it is.

Abort
~~~~~

An abort removes every pending entry of the transaction, so the tables are left as the last commit left them. It
does not wait for the pipe and does not move the epoch. ``ABORT`` is answered ``OK`` with the committed epoch.

When ``BEGIN`` has ``flags[0]`` set, the transaction is all-or-nothing. If any command between its ``BEGIN`` and its
``COMMIT`` is answered with a code other than ``OK``, a malformed command and a repeated ``BEGIN`` included, the
``COMMIT`` aborts the transaction and is answered ``ABORTED`` with the committed epoch. Without the flag, a failed
command loses only its own change, and the ``COMMIT`` commits the others.

.. list-table::
   :header-rows: 1
   :widths: 12 40 14 16 18

   * - Command
     - Condition
     - Code
     - Epoch in the receipt
     - Effect
   * - ``BEGIN``
     - No transaction is open
     - ``OK``
     - committed
     - Opens a transaction.
   * - ``BEGIN``
     - A transaction is open
     - ``BAD_COMMAND``
     - committed
     - None.
   * - ``COMMIT``
     - The transaction is changed, and it is not an all-or-nothing transaction with a failed command
     - ``OK``
     - committed + 1
     - Commits.
   * - ``COMMIT``
     - The transaction is not changed, and it is not an all-or-nothing transaction with a failed command
     - ``OK``
     - committed
     - Closes the transaction.
   * - ``COMMIT``
     - All-or-nothing transaction with a failed command
     - ``ABORTED``
     - committed
     - Aborts.
   * - ``ABORT``
     - A transaction is open
     - ``OK``
     - committed
     - Aborts.
   * - ``COMMIT``, ``ABORT``
     - No transaction is open
     - ``BAD_COMMAND``
     - committed
     - None.

``COMMITS`` counts the epoch increments. ``ABORTS`` counts the aborts, those of ``ABORT`` and those of an aborted
``COMMIT``. ``STATUS.txn_open`` is set from the ``BEGIN`` that opens a transaction until the ``COMMIT`` or ``ABORT``
that ends it starts its work, before that command's receipt is sent. ``STATUS.busy`` is set while a command is received, runs or
waits for its receipt, and is clear between the commands of an open transaction.

No command, and no background step of a rehash, starts before the commit or abort of the previous transaction has
finished step 3, so at most two epochs are ever in the pipe. Consequently a reference model can keep the table of
each epoch: epoch *E* + 1 is epoch *E* with the changes of every command of the transaction whose ``COMMIT`` receipt
carries epoch *E* + 1, applied in command order. A table command outside a transaction is such a transaction, and its
own receipt carries epoch *E* + 1. Every result must equal a lookup in the table of ``res_record.epoch``. A result's
epoch is never lower than that of an earlier result.

The full protocol, with pending states, parity tags and the row-based settle, is described in :doc:`protocol`.

Exact-match commands in a transaction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An exact-match command sees the table as the open transaction has left it. The keys that its earlier commands
inserted are present with their new results, and the keys that they deleted are absent. `Placement`_ treats a slot or
stash entry that holds a pending entry as taken, and such an entry is neither moved by a compaction nor picked as the
victim of a cuckoo move.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command and state of the key
     - Effect
   * - ``EM_INSERT`` of a key that the transaction inserted
     - The pending entry is rewritten in place with the new result and static flag. It stays invisible to lookups
       until the commit. The insert needs no room and cannot fail with ``TABLE_FULL``.
   * - ``EM_DELETE`` of a key that the transaction inserted
     - The pending entry is emptied. Its slots or stash entry are free for the later commands of the transaction.
   * - ``EM_DELETE`` of a committed key
     - The entry becomes pending-delete. Lookups find it until the commit, and its slots stay taken until then.
   * - ``EM_INSERT`` with a new result of a committed key
     - A modify, as outside a transaction. The old copy becomes pending-delete and the new copy is placed.
   * - ``EM_INSERT`` of a committed key that the transaction deleted
     - The key is absent in the transaction, so the insert adds it as a new key. The new copy is placed by the
       placement rule, and the pending-delete of the old copy stays.
   * - ``EM_DELETE`` of a committed key that the transaction deleted
     - ``NOT_FOUND``.

An ``EM_INSERT`` that repeats the result and static flag of the key as the transaction sees it changes nothing and is
answered ``OK``. ``EM_COUNT`` counts committed entries, so it changes only at a commit, by the number of keys that the
transaction added less the number that it removed.

Transaction log
~~~~~~~~~~~~~~~

The block keeps a log of the table rows that hold pending entries of the open transaction, so that the commit or the
abort can rewrite them. The log holds 256 rows. Before a command writes anything, it checks that the rows it adds fit
in the free part of the log. A command that does not fit is answered ``TXN_TOO_LARGE`` and changes nothing, and its
transaction stays open. Every commit and abort empties the log.

A row is counted once for each command that puts a pending-add or a pending-delete into it, even when an earlier
command of the same transaction has already counted it. Stash entries take no log row. The exact-match commands need:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Outcome of the command
     - Log rows
   * - Delete of a committed entry in a bucket
     - 1
   * - Delete of a committed entry in the stash
     - 0
   * - Delete or rewrite of a pending entry of the transaction
     - 0
   * - Insert of a new key placed in a bucket without a chain
     - 1
   * - Insert of a new key placed in the stash, ``CUCKOO_BOUND`` at 0
     - 0
   * - Insert of a new key that finds no room in its buckets, ``CUCKOO_BOUND`` above 0
     - 1 free row before the chain starts. The row is taken when the key ends in a bucket.
   * - Modify of a committed entry
     - 1 for each bucket row that holds the old or the new copy (0, 1 or 2)
   * - A command that changes nothing or fails
     - 0

So the insert of a new key that finds no room is answered ``TXN_TOO_LARGE`` when the log is full and
``CUCKOO_BOUND`` is above 0, even where the key would have gone to the stash. A command outside a transaction needs at
most two rows and never exceeds the log.

Row writes of a transaction
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rewriting or emptying a pending entry in a bucket is one row write, ordered as the row of the old copy in
`Row writes`_. At the commit, after the wait of step 2, and at an abort, the logged rows are written in log order, each
while it still holds a pending slot. A row that is logged a second time has been written already and is not written
again. With error injection armed, the first of these writes takes the injection. An uncorrectable slot is left as
stored, its pending state included.

Ordering with background work
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A rehash starts no row while a transaction is open. ``BEGIN``, like every command, starts at a row boundary of the
rehash, so a row in progress finishes first. A ``REHASH`` sent inside a transaction is answered as outside one, and the
first row of the rehash starts after the transaction has ended. A rehash that paused on a full row resumes at the
commit of a transaction that holds an ``EM_DELETE`` answered ``OK``, and not at an abort. Writes to ``EM_SEED_A`` and
``EM_SEED_B`` are ignored while a transaction is open.

Registers
---------

The AXI4-Lite slave has one 16-bit byte address space of 32-bit registers. Accesses must be aligned, ``wstrb`` is
ignored (every write writes the whole register), and ``awprot`` and ``arprot`` are ignored. Reads and writes of
unmapped addresses return ``SLVERR`` and change nothing. Writes to read-only registers return ``OKAY`` and change
nothing, and reads of write-only registers return 0 with ``OKAY``. The slave handles one read and one write at a
time, and accepts ``AW`` and ``W`` in either order.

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
     - Bits 6:0, the cuckoo chain bound, reset 64. A written 32-bit value above 64 is stored as 64.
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
     - Bit 0 arm, bits 7:4 table, bits 11:8 slot, bit 12 double. See `Error injection`_.
   * - 0x0044
     - ``ERR_INJ_BITS``
     - RW
     - Bits 9:0 first bit position, bits 25:16 second bit position.
   * - 0x0050
     - ``WIN_CTRL``
     - WO
     - Bits 31:30 operation (1 write profile row, 2 write range checker), bits 5:0 index.
   * - 0x0058
     - ``AGING_CTRL``
     - RW
     - Bit 0 ``enable`` of the aging scan, reset 0. Bits 5:4 ``limit``, the age at which an entry is removed, 1 to 3,
       reset 3. A limit of 0 is stored as 1 (see `Aging scan`_).
   * - 0x005C
     - ``AGING_INTERVAL``
     - RW
     - Bits 31:0, the least number of cycles from the start of one scan step to the start of the next, reset
       0x00010000. A pass has 8,256 steps, so the reset value gives a pass of at least 1.35 s at 400 MHz.
   * - 0x0060
     - ``AGING_STATUS``
     - RO
     - Bits 13:0 the next step: {bank, row} for 0 to 8,191, stash entry *i* for 8,192 + *i*. Bits 31:16 the number
       of completed passes, wrapping.
   * - 0x0064
     - ``HIT_WIN_ADDR``
     - RW
     - Bits 12:0 a row as {bank, row} (bank in bits 12:10), bit 16 ``stash`` (then bits 5:0 select the stash entry).
       A write starts a read of the hit and age bits of that row or entry.
   * - 0x0068
     - ``HIT_WIN_DATA``
     - RO
     - Bit 31 ``valid``, set when the read started by the last ``HIT_WIN_ADDR`` write has completed and cleared by
       the write. Bits 11:0 the bits read, slot *s* in bits 3\ *s* + 2 : 3\ *s* with the hit bit lowest (a stash
       entry in bits 2:0). The read waits for a cycle without a hit-bit update, like a scan step.
   * - 0x006C
     - ``LPM_SPLIT``
     - RO
     - Bits 12:0 the committed IPv4/IPv6 split row of L3, reset 6,144. Rows below it hold IPv4 buckets.
   * - 0x0070
     - ``ACL_HIT_WIN_ADDR``
     - RW
     - Bits 8:0 the word to read (see `Hit and age bits`_), bit 31 ``clear`` (clear the bits read). Bit 30 ``valid``
       is read only, cleared by the write and set when the read it started has completed. A write starts a read.
   * - 0x0074
     - ``ACL_HIT_WIN_DATA``
     - RO
     - Bits 31:0 the word read by the last completed ``ACL_HIT_WIN_ADDR`` read.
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
     - EM hit-bit updates dropped (see `Hit and age bits`_). ``IRQ_STATUS`` bit 4 is set by the same event.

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
uncorrectable. Only a scrubbing ``AUDIT`` clears an uncorrectable EM, VRF-default or ACL slot (see `Audit`_), apart
from a slot that a cuckoo chain wrote and its rollback restores (see `Cuckoo chain`_). Until then a key whose
buckets hold one can neither be inserted nor deleted.

Error injection
~~~~~~~~~~~~~~~

Writing ``ERR_INJ_CTRL`` with arm set makes the next row write to the chosen table flip one bit (``double`` clear)
or two bits (``double`` set) of the chosen slot's codeword as it is written. The write can be made by a command, a
settle or abort, a rehash or a scrub, and it can go to any bank of the table. When writes to several banks of the
table complete in the same cycle, the lowest-numbered bank (or L3 half) takes the injection. The flip applies to
whatever the write puts in that slot, changed or not. Arm clears itself when the write is made.

.. list-table::
   :header-rows: 1
   :widths: 14 22 34 30

   * - ``table``
     - Table
     - Slot numbers
     - Codeword bits
   * - 0
     - EM
     - 0 to 3
     - 111
   * - 1
     - L2
     - 0 to 15, the pivot
     - 132
   * - 2
     - L3
     - 0 to 15, in the written half
     - 66
   * - 3
     - VRF defaults
     - 0 IPv4, 1 IPv6
     - 43
   * - 4
     - ACL
     - 0 to 3
     - 390

A bit position beyond the codeword flips nothing, and two equal positions cancel. A slot number beyond the row flips
nothing, but the write still takes the arm. Other table numbers arm nothing that a write takes, and arm then stays
set until ``ERR_INJ_CTRL`` is written again.

Audit
~~~~~

``AUDIT`` reads every slot of one table over a range of rows, in every bank of that table, and returns a digest of
the live entries together with the number of live, corrected and uncorrectable slots. In the same pass it scrubs the
range: a slot read with a corrected single-bit error is written back clean, and an uncorrectable slot is cleared to
empty. The stash, the L1 entries and the ACL overflow array are flop arrays and are not audited.

The audit runs only while no transaction is open and no commit, settle or abort is in progress. While it runs it
owns the maintenance ports of the audited table, and no command, rehash row or aging delete starts. Lookups
continue. They see no difference from the scrub itself, because it changes only slots that a lookup already reads
as their corrected value or treats as empty. The defaults that change when L2 or L3 words are cleared become
visible with one commit (see `Clearing LPM words`_).

Audit command
^^^^^^^^^^^^^

``AUDIT`` (opcode 0x42) has two beats.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``flags[0]``
     - beat 0, 48
     - Check only. When set, the audit reads and reports but writes nothing.
   * - ``arg[3:0]``
     - beat 0, 3:0
     - Table: 0 EM, 1 L2, 2 L3, 3 VRF defaults, 4 ACL. Other ``arg`` bits and flags are ignored.
   * - First row
     - beat 1, 12:0
     - First row of the range, in every bank of the table.
   * - Last row
     - beat 1, 28:16
     - Last row of the range, inclusive.
   * - Padding
     - beat 1, 15:13 and 63:29
     - Zero.

The rows of a table are numbered as its banks are: EM 0 to 1,023, L2 0 to 319, L3 0 to 6,143 (in both halves),
VRF 0 to 4,095 (the VRF number) and ACL 0 to 63. A table number above 4, a set padding bit, a first row above the
last row or a last row beyond the table makes the command malformed. It is answered with ``BAD_COMMAND`` and
reads nothing.

An ``AUDIT`` sent while a transaction is open is answered with ``BAD_COMMAND`` and changes nothing. In an
all-or-nothing transaction it therefore counts as a failed command. An ``AUDIT`` that arrives while the rehash is
between rows waits for the row boundary, like any command.

Audit receipt
^^^^^^^^^^^^^

An audit answered ``OK`` returns a receipt of two beats. The first is the usual receipt header with ``tlast`` clear,
carrying the committed epoch and ``info`` zero. Only an audit that clears an L2 or L3 word moves the epoch. The second
carries the result and ``tlast``:

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Meaning
   * - ``crc_sum``
     - 63:32
     - Sum modulo 2\ :sup:`32` of the digest of every live slot in the range.
   * - ``live_count``
     - 31:16
     - Number of live slots, saturating at 65,535.
   * - ``corrected``
     - 15:8
     - Number of slots read with a corrected error, saturating at 255.
   * - ``uncorrectable``
     - 7:0
     - Number of slots read as uncorrectable, saturating at 255.

A malformed or refused ``AUDIT`` gets the usual one-beat receipt. The counts describe the table as read, before the
scrub. A second audit of the same range returns zero corrected and zero uncorrectable slots. For the EM, VRF and ACL
tables it returns the same digest and live count less the cleared slots. For L2 and L3 it counts only the words of the
routes and pivots that remain. Only an L3 range of more than 2,047 rows can hold more than 65,535 live slots.

Digest
^^^^^^

A slot is live when its word is not uncorrectable and its state says it holds an entry: ``state`` valid for EM, L3
and ACL slots, ``valid`` set for an L2 pivot and ``cur_valid`` set for a VRF default word. Pending states do not occur
while the audit runs and are not live. An EM slot whose ``wide`` bit is set and whose partner slot (slot number
exclusive-or 1) is uncorrectable is not live either.

The digest of a live slot is the standard CRC-32 (polynomial 0x04C11DB7 in reflected form 0xEDB88320, initial
value 0xFFFFFFFF, final inversion, the same function as zlib's ``crc32``). Its input is the slot's digest fields,
concatenated in the order below with the first field most significant, taken as one unsigned number and written
most significant byte first in the number of bytes given. Unused top bits are zero. State, parity tag, generation
bit and ECC bits are never part of it.

.. list-table::
   :header-rows: 1
   :widths: 12 70 9 9

   * - Table
     - Digest fields, most significant first (width in bits)
     - Bits
     - Bytes
   * - EM
     - ``wide`` (1), ``upper`` (1), ``is_static`` (1), ``result`` (24), ``key`` (72)
     - 99
     - 13
   * - L2
     - ``len`` (7), ``key`` (76), ``bkt_valid`` (1), ``bkt`` (14), ``def_valid`` (1), ``def_nexthop`` (16)
     - 115
     - 15
   * - L3
     - ``len`` (7), ``addr`` (32), ``nexthop`` (16)
     - 55
     - 7
   * - VRF
     - ``cur_nexthop`` (16)
     - 16
     - 2
   * - ACL
     - ``wide`` (1), ``priority`` (16), ``rule_id`` (16), ``action`` (24), ``value`` (320)
     - 377
     - 48

An L2 pivot's ``len`` is its key length (12 plus the length of its address prefix), and its ``key`` is {VRF,
address} masked to ``len`` bits, with an IPv4 address in key bits 63:32 and zeros below. ``bkt`` is 2 × row + half
of the pivot's L3 bucket (half 0 for IPv6). ``bkt`` is 0 while ``bkt_valid`` is clear, and ``def_nexthop`` is 0
while ``def_valid`` is clear. An L3 route's ``len`` is its prefix length, and ``addr`` is its address masked to that
length. An IPv6 route holds address bits 63:32 in half 0 and bits 31:0 in half 1.

Every slot counts on its own. A 144-bit EM entry contributes its two slots, told apart by ``upper``, and an IPv6
route contributes slot *s* of both L3 halves. The digest does not depend on where a slot lies, so moving an entry to
another slot leaves the sum unchanged.

Scrub
^^^^^

Each row of the range that holds a corrected slot or a slot to clear is rewritten with one row write. The write
masks the cleared slots, whose new content is all zero (the empty encoding), and the row write's merge puts every
other slot back corrected, or as its stored codeword if it is uncorrectable (see `Error handling`_).

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Table
     - Corrected slot
     - Uncorrectable slot
   * - EM
     - Written back clean.
     - Cleared. The partner of a cleared slot whose ``wide`` bit is set is cleared in the same write.
   * - L2
     - Written back clean.
     - Cleared. The routes of its bucket are withdrawn.
   * - L3
     - Written back clean.
     - Cleared, in both halves for an IPv6 bucket. The route it held is withdrawn.
   * - VRF
     - Written back clean.
     - Cleared, both family words independently.
   * - ACL
     - Written back clean.
     - Cleared.

With error injection armed for the audited table, the first row write of the scrub takes the injection. Every
erroneous word the audit reads sets the matching ``IRQ_STATUS`` bit and is offered to the error log, as for any read
by the update engine. ``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` count lookup reads only and do not change.

A cleared slot is free for the next insert. Its hit and age bits are left as they are and are cleared by the next
placement, and the aging scan skips it because it is empty. After an audit that scrubs all 64 rows of the ACL table,
the ACL engine takes the number of live slots of each bank as its rule count for that bank, so a bank whose last
rule was cleared can be given to another group.

Duration
^^^^^^^^

The audit reads one bank row per cycle for the EM, VRF and ACL tables and one bank row every four cycles for L2 and
L3, in row order with all banks of a row before the next row. A scrubbed row costs no extra cycles unless the bank's
port is still busy with its write when the next row of that bank is due. A full-table audit therefore reads for at
least 8,192 cycles for EM, 5,120 for L2, 49,152 for L3, 4,096 for VRF and 2,048 for ACL. On an idle block with
``m_axis_rcpt_tready`` high, an audit that writes no row takes its read cycles plus 17 to drain, counted from the
rising edge of ``clk`` that accepts the command's last beat to the one that transfers the receipt's last beat (8,209
cycles for a full EM audit). A lookup stream that reads other rows of the same sub-bank can delay it, as for every
maintenance access.

Clearing LPM words
^^^^^^^^^^^^^^^^^^

A route whose word is cleared is withdrawn, and so is every route in the bucket of a cleared pivot, because that
bucket can no longer be found. A default that was copied from a withdrawn route must not keep forwarding its range,
so after the read pass of a scrubbing L2 or L3 audit that found uncorrectable words, the ALPM engine runs one
transaction of its own:

#. Every uncorrectable L3 word of the range is cleared. In a row at or above the split, the word of the same slot
   in the other half is cleared with it.
#. Every uncorrectable pivot of the range is cleared, and its bucket is freed.
#. Every pivot default and every L1 default is made equal to what `Defaults`_ gives for the routes that remain. Only
   defaults that could have come from an affected bucket can change: those of the longer pivots of the same entry
   that the bucket's pivot covers, and those of the longer L1 entries of the family whose key it covers.
#. The changes are committed together, which raises the committed epoch by one, and settled.

A bucket that the clearing leaves without a live route is freed and its pivot removed, as by the delete of its last
route (see `Delete`_). A cleared root pivot of an entry of 12 bits or more is written again as a root without a
bucket, and a row or an L1 entry left without pivots is given back or freed as after a delete. Every live bucket
therefore still holds a route. No bucket or entry merge is tried.

The audit receipt is sent after that settle and carries the new epoch. Lookups stamped with an earlier epoch answer
from the table as it stood, in which the uncorrectable words were already treated as empty and could set
``lpm_err``. From the new epoch on, lookups answer exactly as for the route set without the withdrawn routes and
``lpm_err`` stays clear. A check-only audit, and a scrub that finds no uncorrectable L2 or L3 word, change nothing
and do not move the epoch.

A test can tell which routes an injection withdraws from the placement rules (`Route placement`_). The first route of
a VRF and family under an entry shorter than 12 bits takes slot 0 of a new bucket, and the row write of that insert
takes an armed L3 injection for slot 0. Under an L1 entry of key length 0, the routes of a VRF and family (at most 16
of them, all longer than 0) share the bucket of the VRF's pivot. The first route of another VRF under that entry
writes a copy of the entry's row with the new pivot in the lowest free slot, so an armed L2 injection for the slot of
the first VRF's pivot makes that pivot uncorrectable and withdraws all of that VRF's routes of the family. The VRF
default routes (length 0) are kept in the VRF table and are never withdrawn this way.

Audit limitations
^^^^^^^^^^^^^^^^^

* The clearing of L2 and L3 words described in `Clearing LPM words`_ is not built in this release. A scrubbing
  audit reports an uncorrectable L2 or L3 word, leaves it as stored and does not move the epoch.
* The two halves of an IPv6 route are audited as independent slots. A half whose partner is uncorrectable is still
  live.
* ``EM_COUNT`` is not changed when the audit clears an EM slot, because the content of an uncorrectable slot is
  unknown.

Hit and age bits
~~~~~~~~~~~~~~~~

Every EM slot and stash entry has a hit bit and a two-bit age, and every ACL slot and overflow entry has a hit bit.
The EM bits are kept in a 1r1w RAM of 8,192 rows of 12 bits (one row per bank row) and in flops for the 64 stash
entries. The ACL bits are flops, 8,192 for the banks and 256 for the overflow. Neither the reset nor the init sweep
writes the RAM, so the bits of a bucket slot are defined only from the first placement in that slot. The stash and
ACL bits read zero after reset.

EM bits
^^^^^^^

A lookup hit sets the hit bit of the entry it found and clears its age (both slots of a 144-bit entry). A step of
the aging scan turns a set hit bit into age 0 with the hit bit clear, and otherwise adds one to the age, up to 3.
When the update engine places a new entry, it clears the bits of the entry's slot or slots, or of its stash entry.

The bits follow an entry that the engine moves, so a move neither resets nor advances the entry's age. Where a move
merges two sets of bits of the same entry, the result has the hit bit set if either had it and the smaller of the
two ages.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Move
     - Bits
   * - Cuckoo displacement
     - When the displaced entry is copied into a move-reserve stash entry (60 to 63), its bits are copied to that
       entry. When the row write that overwrites its old slot completes, the old slot's bits are merged into the
       copy's, which takes the hits that arrived in between.
   * - Cuckoo placement and rollback write
     - When the row write that puts an entry back into a bucket (at its new place, or at its old place during a
       rollback) completes, the bits of the entry's move-reserve copy are copied to its slot or slots.
   * - Compaction
     - When the row write that moves the entry and places the new key completes, the bits of the moved entry are
       copied to its new slot. The bits of the new key's slots are cleared after that copy.
   * - Rehash copy
     - The bits of the old slot are copied to the new slots when the copy is written. When the old slots are
       emptied, a drain after the cursor has passed the row, the old slot's bits are merged into the new slots' bits,
       which takes the hits of lookups that still chose the old seed.

A move takes one cycle of the bit store, or two when it copies between two different rows (a rehash copy). The bits
of a slot that an entry has left keep their value and are cleared or overwritten when the next entry is placed
there.

A lookup hit is not applied, and is counted in ``HIT_DROPS`` and ``IRQ_STATUS`` bit 4, in two cases:

* The hit arrives in a cycle in which the bit store applies a clear or a move step of the engine. The engine's
  update wins, whichever slot the hit names.
* The hit names a slot that a cuckoo, rollback or compaction row write has just given to another entry. For 22 cycles
  (``LOOKUP_LATENCY``) after the engine hands over the move of such a write, a hit naming any slot of that write is
  dropped, because it can come from a lookup that read the row before the write as well as after it. At most four
  rows are guarded at once, which the engine's chain rate never exceeds.

The engine hands over the move of every such write after the write has completed, at most four cycles after the
table reports it done. A lookup reads its row six cycles before its hit reaches the bit store. A hit of a lookup that
read the row before the write therefore arrives before the move, which carries it with the bits, or inside the guard.
A hit of a lookup that read the row after the write arrives inside the guard or after it. This holds however long the
write waits for its table port, so every hit of a moved entry is either applied to the entry's bits or dropped and
counted.

A hit that names a move-reserve stash entry after that entry's bits have been copied back into a bucket comes from a
lookup that found the copy before the entry returned. It is applied to the slot that the entry went to (hit bit set
and age cleared there), until the reserve entry takes its next copy. Such a hit is not counted as dropped.

The bits of one row, or of one stash entry, can be read through ``HIT_WIN_ADDR`` and ``HIT_WIN_DATA``. Slot *s* of a
row is in bits 3\ *s* + 2 : 3\ *s* of ``HIT_WIN_DATA``, the hit bit in bit 3\ *s* and the age above it. A stash entry
is in bits 2:0. The read does not change the bits.

ACL bits
^^^^^^^^

Every ACL lookup sets the hit bit of the winner of each bank lane (the best visible matching slot of banks 2\ *l* and
2\ *l* + 1 for lane *l*, by the rank used for the result) and of the overflow winner. The bit of a lane winner that
loses the final merge is set as well, so a set bit means that the rule matched and was the best in its lane, not that
it decided the result. The final winner's bit is always among those set. A lookup that hits nothing, or whose matching
slot is uncorrectable, sets no bit for that slot. A bit set by a lookup is visible to a window read started after the
lookup's result has left the block.

When the update engine places a rule (an insert of a new rule, or a change of priority or action that writes a new
copy), it clears the bit of the slot or overflow entry that receives it, at the placement decision. A lookup bit set
in the same cycle at that location is discarded, which loses nothing because the location held no visible rule. A
delete leaves the bit as it is.

The bits are read 32 at a time through ``ACL_HIT_WIN_ADDR`` and ``ACL_HIT_WIN_DATA``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Word *w*
     - Bit *k* of ``ACL_HIT_WIN_DATA``
   * - 0 to 255
     - Bank *w* / 8, row 8 (*w* mod 8) + *k* / 4, slot *k* mod 4.
   * - 256 to 263
     - Overflow entry 32 (*w* - 256) + *k*.
   * - 264 to 511
     - 0.

A write of ``ACL_HIT_WIN_ADDR`` starts the read of one word, which completes two cycles after the write is accepted.
With ``clear`` set, the 32 bits read are cleared in the cycle in which they are read, and a bit set by a lookup in
that same cycle stays set for the next read. A word can therefore be polled with ``clear`` set without losing a
hit.

ACL bits are not aged.

Aging scan
^^^^^^^^^^

While ``AGING_CTRL.enable`` is set, the aging scan walks the hit and age bits in steps. Each step covers one row, in
the order bank 0 row 0 to bank 7 row 1,023, and then one stash entry, entries 0 to 63. After stash entry 63 the walk
starts again at bank 0 row 0 and ``AGING_STATUS.passes`` increments. In a step every slot of the row is aged:

* a slot whose hit bit is set gets hit bit 0 and age 0,
* any other slot gets its age incremented, and an age of 3 stays 3.

A step starts at least ``AGING_INTERVAL`` cycles after the start of the previous one, and only in a turn that the
update controller gives it between commands and rehash rows (see `Share of the scan`_). Hit-bit updates of lookups
and of the update engine go first, so a step waits for a cycle without one. A lookup stream that hits in every cycle
therefore holds the scan, and a held scan ages nothing.

An entry whose age reaches ``AGING_CTRL.limit`` (1 to 3) in a step is removed when it is valid and not static. The
entry is deleted as an ``EM_DELETE`` in a transaction of its own, with its own commit, before any later command starts,
and the block sends an ``AGED`` receipt that carries the key. A 144-bit entry is removed once. With limit *L*, an
entry that lookups do not hit is removed in the *L*-th step of its row after it was placed, or in the (*L* + 1)-th step
after its last hit. A limit of 1 can therefore remove an entry in the first step of its row after the insert.

The entries that a step finds aged are removed in the turn of the step, before any command or rehash row starts. A step
that gives its turn back as its read is granted offers nothing, and its aged entries are removed in the next pass,
because their age stays at or above the limit. A lookup hit that arrives after the step of its row does not save an
entry that the step found aged. A delete that fails, for example on an uncorrectable word in one of the key's
buckets, changes nothing and sends no receipt.

Which entries are removed depends on when the steps run, so a model cannot predict the ``AGED`` receipts. It can check
that each one names a valid, non-static key of the table at the previous epoch, that its epoch is one above that
epoch, and that the key is absent from the table of the new epoch.

Share of the scan
"""""""""""""""""

The update controller runs commands, rehash rows and scan steps one at a time. A step is due once ``AGING_INTERVAL``
cycles have passed since the start of the previous step. The controller gives a due step a turn at a boundary, that is
a cycle in which no transaction is open and no command, notice, rehash row, settle or aged removal is in progress. The
step gets the turn at the first boundary after a command or a rehash row has started since its previous turn, and at
any boundary at which no command header and no rehash row is waiting.

Once a due step is owed a turn, no command header is accepted and no rehash row starts until the turn ends. While a
transaction is open this hold does not apply, and the step waits for the transaction to close. During the turn the
step reads and ages its row, and the controller removes the entries that the step found aged, one offer after the
other. The turn ends when the last offer has been taken, or when the read data returns if there is no offer. With a
steady stream of commands, and with a rehash running, steps and commands therefore alternate, and between two steps
at most one command runs together with the rehash row that it waits for.

The time between two increments of ``AGING_STATUS.passes`` is at most

   *T* = 8,256 × (``AGING_INTERVAL`` + *W* + 8) + *A* + *H* cycles,

where 8,256 is the number of steps in a pass and the terms are those of the following table. Cycles in which a
transaction is open are not counted in *T*.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Term
     - Meaning
   * - *W*
     - The longest command of the pass, from the cycle in which the controller accepts its header to the cycle in
       which the last beat of its receipt leaves. If a rehash runs during the pass, the longest rehash row is added,
       from the start of the row to its boundary, including the notice that the row raises.
   * - *A*
     - For every offer taken in the pass, 4 cycles plus the cycles from the one in which the offer is taken to the one
       in which the controller is idle again. The scan offers every slot whose age has reached the limit, empty slots
       included, and an offer without a removable entry ends after its row read (see `Removal`_).
   * - *H*
     - The cycles in which a step that holds its turn waits for the bit store, because a lookup hit or a window read
       goes first.

A step whose turn has lasted 16 cycles without the bit store taking its read gives the turn back, so that lookups
that hit in every cycle cannot hold commands. Each such turn delays the next command by up to 20 cycles, and the step
takes its next turn after that command. A pass in which a turn is given back is not bound by *T*.

Receipts of the aging scan
""""""""""""""""""""""""""

An ``AGED`` receipt answers no command. It has opcode ``AGED`` (0x50), code ``OK``, cookie 0 and the epoch of the
commit that removed the entry, and it leaves before the receipt of every command that starts after the removal. It is
counted in ``RECEIPTS[0]``, ``AGED`` and ``COMMITS``, but not in ``COMMANDS``. The key follows in the layout of
``EM_INSERT``:

.. list-table::
   :header-rows: 1
   :widths: 10 70 20

   * - Beat
     - Contents
     - ``tlast``
   * - 0
     - Receipt header, ``info`` bit 0 set for a 144-bit key, bit 1 set when the entry was in the stash, other bits 0.
     - 0
   * - 1
     - key[63:0]
     - 0
   * - 2
     - 72-bit key: {56 zero bits, key[71:64]}. 144-bit key: key[127:64].
     - 1 for a 72-bit key
   * - 3
     - 144-bit key only: {48 zero bits, key[143:128]}.
     - 1

Aged deletes
^^^^^^^^^^^^

The aging scan offers the entries it found aged to the update controller, one at a time. An offer names a location,
either a bank, row and slot, or a stash index. The controller decides whether the location holds an entry that
may be removed, and removes it.

The controller accepts offers only while it is idle. It is idle while all of the following hold:

* no transaction is open,
* no command is being received, is running or waits for its receipt,
* no rehash row, commit drain, settle or abort walk is in progress and no rehash notice waits,
* the scan holds its turn (see `Share of the scan`_),
* the initialization sweep has ended.

The idle indication to the scan is registered. It rises in the cycle after these conditions are first met, and
it falls in the cycle after the controller takes an offer or the turn ends. An offer that is present while the
controller is idle is taken in that cycle. No command header is accepted and no rehash row starts during a turn.

Removal
"""""""

A taken offer is handled as follows:

1. For a row location, the row is read once through the EM maintenance port. For a stash location, the stash
   entry is read from the stash flops.
2. The offer is skipped, with no write, receipt or count, when one of the conditions in the table below holds.
3. Otherwise the key of the entry is deleted exactly as an ``EM_DELETE`` sent outside a transaction, with the key
   width of the entry. The delete is a transaction of its own, with its own commit, drain and settle.
4. When the delete succeeds, the ``AGED`` notice is sent and ``AGED`` is counted once. When it fails, for example
   because another bucket of the key holds an uncorrectable word, nothing changes and nothing is sent.

.. list-table::
   :header-rows: 1

   * - Location
     - Skipped when
   * - Row slot
     - the slot is not ``VALID``, is static, or has ``upper`` set (the odd half of a 144-bit pair, which is offered
       through its even slot), or the read reports an uncorrectable word in the slot or, for a 144-bit entry, in
       the other half of the pair
   * - Stash entry
     - the entry is not ``VALID``, is static, or is the copy of a cuckoo move

For a 144-bit entry the key is taken from both slots of the pair, bits 143:72 from the even slot and bits 71:0
from the odd slot. The hit and age bits of a removed entry are left as they are, and the next placement in that
slot clears them.

An aged delete counts in ``RECEIPTS[0]``, ``AGED`` and ``COMMITS``, and not in ``COMMANDS``. For a paused rehash it
counts as an ``EM_DELETE`` answered ``OK``, so its commit resumes the rehash.

While the controller removes an entry, ``STATUS.busy`` is set and no command, rehash row or audit starts. The
command stream is held back, and commands that arrive meanwhile are taken after the notice has been sent.

While a rehash is active and not paused, the controller starts the next rehash row at every row boundary that is not
given to the scan, so a step is taken between two rehash rows when it is owed a turn.

Rules for parts not yet built
-----------------------------

The following rules bind the parts that later releases add. They are stated here so that the tests can be planned
with them.

* An audit that finds an uncorrectable L2 or L3 word clears it, withdraws the routes it held and recomputes the
  defaults in one commit, as given in `Clearing LPM words`_.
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
   * - A lookup hit and the update engine's clear or move step of the EM hit bits in the same cycle
     - The engine's update wins, and the hit update is dropped and counted, whichever slot it names.
   * - A lookup hit on a slot within 22 cycles of a move that gave the slot to another entry
     - The hit update is dropped and counted.
   * - A lookup hit on a move-reserve stash entry whose entry is back in a bucket
     - The hit is applied to the entry's slot in the bucket.
   * - An ACL lookup and the placement clear of the same slot or overflow entry in the same cycle
     - The clear wins.
   * - An ACL lookup and a clearing window read of the same word in the same cycle
     - The lookup's bit stays set.
   * - A command and the init sweep
     - The command waits until the sweep has ended.
   * - A lookup hit and an aging step of the same row
     - The hit goes first and the step waits. A hit in any later cycle is applied after the step, so it is never
       lost.
   * - A command and the aging scan
     - A step starts only in a turn, while no command or transaction is in progress. A due step takes its turn after
       at most one command and the rehash row that the command waits for, as stated in `Share of the scan`_. No
       command starts between a step and the removal of the row's aged entries.
   * - A command, an aged entry and an audit
     - Each waits for the one in progress. An offered aged entry goes ahead of a waiting command and the next rehash
       row. While an audit runs, no command, rehash row or aged delete starts.
   * - An AXI4-Lite access in the first cycle after reset
     - Not accepted until the internal reset has released; then as stated in `Clock and reset`_.
   * - A seed write and a command in progress or an open transaction
     - The write is ignored.
   * - A command and a rehash row in progress
     - The command starts when the row is finished. The rehash starts no row while a command is in progress, a
       transaction is open or the aging scan holds or is owed a turn.
   * - A read and a write on AXI4-Lite in the same cycle
     - Both are served. A read of the register being written returns either the old or the new value.
   * - A lookup stream and the update engine's table accesses
     - The update engine's access to a table row waits while lookups use other rows of the same memory sub-bank in
       every cycle, so a command can be delayed by such a stream (counted in ``MNT_STALLS``). A lookup stream that
       reads the same row never delays it.

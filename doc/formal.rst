Formal verification
===================

Two kinds of unit are proved with SymbiYosys. For the FIFO, one table-memory bank, the exact-match stash and the host
command and receipt queues, the proofs cover what random simulation reaches least reliably: order and loss in
queues, ownership of a memory port between the lookup and the maintenance path, the contents of a row through
read-modify-write, forwarding and read sharing, and the time a write takes when its port is free. The SECDED encoder
and decoder, the ACL lane winner and 17-way merge, the L2 longest-pivot select and the port-range checkers are
proved against an independent reference in the harness, for every input the unit can see.

Each property is written twice under one name. The harness in ``dv/formal`` states it as a clocked assertion of a
single expression, which is the form Yosys reads through ``read_slang``. The bound checker in ``rtl/chk`` states it
as a concurrent assertion, so every Verilator run that binds the checker evaluates it as well. The checkers hold
further assertions with no formal counterpart, such as X checks and the rules that a unit's neighbours must keep.
The SECDED and L2 checkers state some properties in another form, as their sections describe.

Every checker arms its assertions only after it has seen its own reset. A flag (``chk_reset_seen``) is set while
``rst_n`` is low and powers up low through its declaration. The ``chk_live`` flop that disables the assertions also
powers up low and rises at the first edge after a seen reset ends. The update-engine checkers disable their
assertions through ``reset_active``, which is high in reset and until a reset has been seen. Note that a reset synchronizer that powers up low
gives the flops behind it no reset edge in simulation, so the flops keep their random power-up state up to the first
clock edge. A checker that waits for a reset it has seen never evaluates that state, so the top-level harness checks
assertions from the first clock edge with every simulator seed. A failure in any edge, the first one included, ends
the test with ``assertion failed in the RTL in cycle`` *n*. The harness still starts its own port checks at the third
edge of the first reset.

Harnesses
---------

A harness instantiates the unit, leaves every input free and assumes only a reset in the first cycle. The bank
harness also assumes that the init sweep, if any, takes a prefix of the run right after reset, as ``kc_tmem`` drives
it. The range-checker harness assumes that the stage 3 valid bit is the stage 2 valid bit of the cycle before, as
the key builder registers it, and compares from the first lookup that reaches stage 4, because the range checker has
no reset. Expected values come from a reference model in the harness, never from the unit.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Harness
     - Reference model
   * - ``kc_fifo_fv``
     - A shift-register queue whose head is entry 0, filled from the accepted input beats.
   * - ``kc_host_cmd_fv``
     - One such queue for each stream, each beat held with its ``tlast``.
   * - ``kc_tmem_bank_fv``
     - A shadow of one watched row, see below.
   * - ``kc_em_stash_fv``
     - One watched entry, its previous value, and whether it answers the lookup of the compare cycle.
   * - ``kc_secded_fv``
     - A Hamming code derived from the bit positions (data bits on every position from 3 up that is not a power of
       two, check bit *i* over the positions with bit *i* set, overall parity on top), and its syndrome decoder.
   * - ``kc_acl_lane_fv``
     - A linear scan of the eight slots of the lane, bank 0 first, that takes a later hit only with a higher
       priority, or an equal priority and a lower rule ID.
   * - ``kc_acl_merge_fv``
     - The same scan over lanes 0 to 15 and then the overflow winner.
   * - ``kc_lpm_l2_fv``
     - The 64 pivots of the compare cycle and whether each matches the lookup key.
   * - ``kc_range_chk_fv``
     - The 16-bit field read from the parse vector rotated left by the configured byte, and the bounds.

A watched row or entry is a register without reset that keeps its value. The solver picks it once for each run, so
a proof holds for every row or entry.

Each slot of the watched row is unknown, clean with its data, or poisoned with its raw codeword. A write lands in the
cycle before ``mnt_wdone``, and the slot then changes as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Slot afterwards
   * - Reset
     - Unknown
   * - Init sweep write of the row's address
     - Clean, zero
   * - Write lands, with an injection into the slot
     - Unknown
   * - Write lands, slot in the write mask
     - Clean, the write data
   * - Write lands, slot outside the mask and unknown
     - Poisoned with the raw codeword that the read phase saw if it was uncorrectable, else clean with the data it
       saw
   * - Anything else
     - Unchanged

The unknown state lets a run start from any stored contents, so the poison rule and the write-back of corrected
slots are checked without a sweep. A lookup or a maintenance read granted in cycle *t* is expected to return the row
after every write that landed in cycle *t* or earlier. A write that lands in the cycle of a lookup of its row must
therefore be forwarded to that lookup.

Proofs
------

The FIFO is proved with ``abc pdr``, which finds its own invariants. The other units are proved by k-induction with
``smtbmc`` and Bitwuzla. Their harnesses carry lemmas, named ``l_*``, that relate internal state to the reference
model: the stored word of the watched row, the state, request and merged codeword of the write in flight, the
compare stage of the watched stash entry, and the queue contents behind the FIFO pointers. Lemmas are proved together
with the properties. They name internal signals of the unit, so a change to those signals needs a change to the
harness. Yosys checks a clocked assertion against the values of the previous step, so an sby depth of *d* is an
induction over *d* - 1 steps.

The stash and the host queues are proved at their full size, because the package fixes the number of stash entries
and the queue depths. The reference proofs are also at full size: every codeword width of the design, the two banks
of a lane, the 17 merge candidates, the 64 pivots of the L2 select and the 16 range checkers. Their pipelines are
short and have no feedback apart from result registers that hold a miss, so k-induction over the pipeline length
proves them without lemmas. Every proof is complete at its size, and none is bounded.

.. list-table::
   :header-rows: 1
   :widths: 16 32 12 20 20

   * - Unit
     - Size
     - Task
     - Method
     - Time
   * - ``kc_fifo``
     - ``WIDTH`` 4, ``DEPTH`` 1, 3, 4 and 8
     - ``d1`` to ``d8``
     - ``abc pdr``
     - under 1 s, 1 s, 2 s, 23 s
   * - ``kc_tmem_bank``
     - ``SLOT_W`` 4, ``SLOTS`` 2, ``ROWS`` 4, ``SUB_BANKS`` 2, ``INIT_ROW_W`` 2
     - ``prove``
     - k-induction, depth 6
     - 2 s
   * - ``kc_em_stash``
     - 64 entries, 144-bit keys
     - ``entry``, ``lookup``
     - k-induction, depth 2
     - 31 s, 31 s
   * - ``kc_host_cmd``
     - two queues of 64 beats of 65 bits
     - ``cmd``, ``rcpt``
     - k-induction, depth 2
     - 39 s, 30 s
   * - ``kc_secded``
     - ``DATA_W`` 36, 58, 103, 123 and 380
     - ``w36`` to ``w380``
     - one step, depth 2
     - 6 s, 10 s, 13 s, 14 s, 30 s
   * - ``kc_acl_lane``
     - two banks of four 380-bit slots
     - ``prove``
     - k-induction, depth 4
     - 15 s
   * - ``kc_acl_merge``
     - 16 lanes and the overflow winner
     - ``prove``
     - k-induction, depth 12
     - 85 s
   * - ``kc_lpm_l2``
     - four banks of 16 pivots
     - ``prove``
     - k-induction, depth 3
     - 123 s
   * - ``kc_range_chk``
     - 16 checkers over a 512-bit vector
     - ``prove``
     - k-induction, depth 4
     - 142 s

Each sby file other than ``kc_secded.sby`` also has a ``cover`` task, which must reach every cover statement of its
harness: depth 16 for the FIFO (at ``DEPTH`` 4, under 1 s), 24 for the bank (6 s), 6 for the stash (32 s) and 70 for
the host queues (8 s). The covers of the reference harnesses reach a winner in the second bank of a lane (depth 6),
an overflow winner through the merge (depth 14), a pivot default picked by the L2 select (depth 16) and a hit on a
field that wraps past the last byte of the parse vector (depth 5).

The times of the first four units were measured with ``make formal`` on 8 hardware threads. The reference proofs
were timed with ``make formal-<unit>``, one unit at a time, on a shared machine that was running other builds with a
load average between 13 and 30 on its 8 threads. Their covers took 6 s (lane), 5 s (merge), 112 s (L2 select) and
13 s (range checkers) in the same runs.

Running
-------

``make formal`` runs the default tasks of every sby file and fails on any task that fails, stays undecided, times out
or breaks. The target is defined in ``dv/formal/formal.mk``. Results go to ``$(BUILD)/formal/<unit>_<task>``, where
``status`` and ``logfile.txt`` give the verdict and a failing task leaves its trace under ``engine_0``.

An induction failure can start from a state that reset never reaches. The bank, stash and host sby files therefore
have a ``bmc`` task, outside the defaults, that searches for a trace from reset (depth 24, 10 and 16). It is run from
``dv/formal``, for example ``sby -f --prefix <folder> kc_tmem_bank.sby bmc``.

FIFO properties
---------------

Proved on ``kc_fifo`` and asserted in ``kc_fifo_chk``, which binds to every FIFO of the design.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``a_count_range``
     - ``count`` never exceeds ``DEPTH``.
   * - ``a_space_count``
     - ``space`` equals ``DEPTH`` minus ``count``.
   * - ``a_count_step``
     - ``count`` changes by the accepted input beat minus the accepted output beat.
   * - ``a_level``
     - ``count`` equals the fill of the reference queue.
   * - ``a_no_overflow``
     - A beat is accepted only while ``count`` is below ``DEPTH``.
   * - ``a_no_underflow``
     - A beat leaves only while ``count`` is not zero.
   * - ``a_out_valid_count``
     - ``out_valid`` is high exactly when ``count`` is not zero.
   * - ``a_in_ready_count``
     - ``in_ready`` is high exactly when ``count`` is below ``DEPTH``.
   * - ``a_order``
     - The output beat equals the head of the reference queue, so beats leave in order, each once, and none is lost.
   * - ``a_out_held``
     - A refused output beat stays valid and unchanged.

The covers reach a full queue that takes and gives a beat in one cycle (``c_full_pass``), and a full queue after more
than ``DEPTH`` beats have left, with both pointers wrapped (``c_lap_full``).

Host queue properties
---------------------

Proved on ``kc_host_cmd`` and asserted in ``kc_host_cmd_chk``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``a_reset_quiet``
     - In reset and in the cycle after it, ``s_axis_cmd_tready``, ``cmd_upd_valid`` and ``m_axis_rcpt_tvalid`` are low.
   * - ``a_cmd_after_init``
     - ``s_axis_cmd_tready`` is high only when ``tmem_host_init_done`` is.
   * - ``a_cmd_out_hold``, ``a_rcpt_out_hold``
     - A refused beat to the update engine or to the host stays valid and unchanged.
   * - ``a_cmd_level``, ``a_rcpt_level``
     - Each queue holds the accepted beats that have not left, at most 64, and its valid, empty and space outputs
       follow that count.
   * - ``a_cmd_order``, ``a_rcpt_order``
     - Each output beat, ``tlast`` included, equals the oldest accepted beat that has not left.
   * - ``a_rcpt_full``
     - ``rcpt_host_full`` is high exactly when the receipt queue has no space.
   * - ``a_rcpt_full_stops``
     - A full receipt queue refuses the update engine.

The covers reach each queue full while a beat leaves (``c_cmd_full``, ``c_rcpt_full``).

Table-memory bank properties
----------------------------

Proved on ``kc_tmem_bank`` and asserted in ``kc_tmem_bank_chk``, which keeps the shadow for every row of the bank
rather than for a watched one.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``a_no_gnt_in_init``
     - No maintenance grant and no row write during the init sweep.
   * - ``a_gnt_rule``
     - ``mnt_gnt`` is high exactly when the sweep is over, no row write is in flight or its ``mnt_wdone`` is high,
       and the lookup of the cycle uses another sub-bank or reads the same row.
   * - ``a_wr_port``
     - A row write lands on a sub-bank that a lookup uses only when the lookup reads the same row.
   * - ``a_lkp_latency``
     - Every lookup outside the sweep is served, with its result 3 cycles later.
   * - ``a_mnt_read_latency``
     - ``mnt_rvalid`` is high exactly 3 cycles after each granted read.
   * - ``a_merge_age``
     - The merge of a row write is exactly 3 cycles after its grant.
   * - ``a_inj_ready_merge``, ``a_inj_taken``
     - ``inj_ready`` marks the merge, and ``inj_taken`` is ``inj_valid`` in that cycle.
   * - ``a_wdone_age``
     - ``mnt_wdone`` comes only for a write in flight, 5 or more cycles after its grant.
   * - ``a_write_progress``
     - Once merged, a write lands in the first cycle in which the lookup leaves its sub-bank or reads its row, and
       ``mnt_wdone`` follows. A write whose sub-bank stays free completes 5 cycles after its grant.
   * - ``a_lkp_clean``, ``a_lkp_poison``
     - A lookup returns every clean slot of the shadow with its data and no error flag, and every poisoned slot as
       uncorrectable.
   * - ``a_mnt_clean``, ``a_mnt_poison``
     - A maintenance read returns every clean slot with its data and no error flag, and every poisoned slot as
       uncorrectable with its raw codeword.
   * - ``a_merge_clean``, ``a_merge_poison``
     - The read phase of a row write sees the row as a maintenance read would.

The covers reach a lookup that gets a forwarded write of changed data (``c_forward``), a maintenance read that shares
the lookup's read of its row (``c_share``), a write that waited for its port (``c_wait``), a poisoned slot read back
after a write of its row (``c_poison_kept``) and a corrected slot written back clean (``c_fix_cleaned``).

Stash properties
----------------

Proved on ``kc_em_stash`` for the watched entry and asserted in ``kc_em_stash_chk`` for every entry.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``a_write``
     - An entry written through the write port holds the written value in the next cycle.
   * - ``a_hold``
     - An entry that is not written, settled or aborted keeps every field.
   * - ``a_settle_pending_only``
     - A settle turns a pending add valid and a pending delete empty, leaves valid and empty entries alone and
       changes no other field.
   * - ``a_abort_pending_only``
     - An abort turns a pending add empty and a pending delete valid, leaves valid and empty entries alone and
       changes no other field.
   * - ``a_hit_needs_lookup``
     - A hit at stage 10 needs a lookup at stage 8.
   * - ``a_hit_found``
     - When an entry answers the lookup in its compare cycle (stage 8), the hit is reported with that entry or a
       lower one.
   * - ``a_hit_entry``
     - A reported entry answered the lookup in the compare cycle, and the result is its result of that cycle.

An entry answers a lookup when it is visible at the lookup's epoch parity and its width and key equal the lookup's.
The write port takes precedence over a settle or an abort for the entry it writes. The covers reach a settle of a
pending add, an abort of a pending delete, and a hit whose result was rewritten after the compare cycle.

SECDED properties
-----------------

Proved on ``kc_secded_enc`` and ``kc_secded_dec`` for every codeword width of the design: 36 data bits (VRF
defaults), 58 (L3 routes), 103 (exact-match slots), 123 (L2 pivots) and 380 (ACL slots). Asserted in
``kc_secded_chk``, which binds to every table-memory bank and checks its write encoders, its lookup decoders
(``a_dec_reference``) and its maintenance decoders (``a_mnt_dec_reference``).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``a_enc_reference``
     - The codeword equals the reference code of the data.
   * - ``a_dec_reference``
     - For every received word, the data and both flags equal those of the reference decoder. The checker states it
       without the original data: a word with no flag is the codeword of its data, a corrected word is one bit away
       from the codeword of its data, and an uncorrectable word has odd parity and a syndrome past the last position,
       or even parity and a nonzero syndrome.
   * - ``a_clean``
     - A codeword decodes to its data with neither flag.

The reference decoder flips the data bit whose position the syndrome names when the parity of the whole word is
odd, reports a corrected word for any syndrome up to the last position, and an uncorrectable word otherwise. One
flipped bit gives its own position as syndrome with odd parity, and two flipped bits give the sum modulo 2 of two
distinct positions, which is not zero, with even parity. Every single-bit error is therefore corrected and every
double-bit error flagged. The round trip itself (encode, flip, decode) is not given to the solver, because the
cancellation of the data bits in the syndrome is a parity argument that SAT solvers do not finish at 58 bits or more
in 5 minutes.

ACL winner properties
---------------------

Proved on ``kc_acl_lane`` and ``kc_acl_merge`` and asserted in ``kc_acl_lane_chk`` and ``kc_acl_merge_chk``, which bind
to the 16 lanes and the merge of the lookup.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``a_lane_result``
     - The lane result in stage 11 is the rule the scan finds among the visible slots of the rows read, matched
       under each bank's mask and not uncorrectable, with every field of the compare cycle, or zero on a miss.
   * - ``a_lane_location``
     - The bank and slot reported for a hit are those of the rule the scan finds.
   * - ``a_lane_idle``
     - Without a lookup the lane result is zero.
   * - ``a_lane_err``
     - The lane error flag in stage 10 is set exactly when a slot read for a lookup was uncorrectable.
   * - ``a_merge_result``
     - The result in stage 19 is the rule the scan finds among the 16 lane results of stage 11 and the overflow winner
       of stage 10, with the error flag of any lane of that lookup, or zero without a lookup.

Equal priority and rule ID go to the lower position in both scans, and the banks win over the overflow winner.

L2 select properties
--------------------

Proved on ``kc_lpm_lkp`` for the select of stages 13 and 14 and asserted in ``kc_lpm_l2_chk``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``a_l2_match``
     - A pivot matches exactly when its bank was read, it is valid and not uncorrectable, and its top ``len`` bits
       equal those of the lookup key (watched pivot).
   * - ``a_l2_hit``
     - The select hits exactly when a pivot matched.
   * - ``a_l2_longest``
     - No matching pivot is longer than the one picked, and one of that length matched.
   * - ``a_l2_pivot``
     - The bucket and the default are those of the first matching pivot of that length, bank 0 first. The default
       counts only for a pivot of at least 12 bits.

The last three properties together state the result of a linear scan that takes a later pivot only when it is
strictly longer. They are written in this form because the solver does not finish a direct comparison of the
two-level tree with a 64-step scan in 10 minutes. The checker compares with the linear scan itself.

Range-checker properties
------------------------

Proved on ``kc_range_chk`` and asserted in ``kc_range_hits_chk``, which binds to the key builder.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Property
     - Statement
   * - ``a_range_hits``
     - Each hit bit in stage 4 is set exactly when the checker is enabled, the profile's range mask selects it and
       the field at the configured byte lies within the bounds, both included. The field, the bounds and the mask
       are those of stage 2. The bits hold while no lookup passes.

Selects without a proof
-----------------------

The L1 longest-pivot select of ``kc_lpm_l1`` and the overflow winner tree of ``kc_acl_ovf`` have no proof. Both read
flop arrays of 512 and 256 entries that neither module can shrink through a parameter, and a full-size run of the L1
harness did not finish its elaboration and first induction step within 25 minutes. Their results are compared with a
linear scan of the compare cycle in simulation, by ``a_result`` of ``kc_lpm_l1_chk`` and of ``kc_acl_ovf_chk``.

Faults rejected
---------------

Each of the following one-line faults makes its proof fail. A bounded run from reset gives a trace for every one
except the lane fault, whose induction fails without a trace at the depth of the proof.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Unit
     - Fault
     - First failing property
   * - ``kc_fifo``
     - Write pointer without the wrap at ``DEPTH`` - 1 (``DEPTH`` 3)
     - ``a_order``
   * - ``kc_fifo``
     - Output read at the write pointer
     - ``a_order``
   * - ``kc_tmem_bank``
     - Grant while a row write is in flight
     - ``a_gnt_rule``
   * - ``kc_tmem_bank``
     - Unchanged uncorrectable slot re-encoded
     - ``l_wr_pending_poison``
   * - ``kc_tmem_bank``
     - No forwarding to a lookup of the row being written
     - ``a_lkp_poison``
   * - ``kc_tmem_bank``
     - A row write waits for a lookup of its own row
     - ``a_write_progress``
   * - ``kc_em_stash``
     - Settle turns a pending delete valid
     - ``a_settle_pending_only``
   * - ``kc_em_stash``
     - Result taken one cycle after the compare
     - ``a_hit_entry``
   * - ``kc_host_cmd``
     - ``tlast`` of receipts dropped
     - ``a_rcpt_order``
   * - ``kc_secded_dec``
     - Syndrome of the last position taken as out of range (``DATA_W`` 58)
     - ``a_dec_reference``
   * - ``kc_acl_lane``
     - A pair of slots with equal rule IDs goes to the second slot
     - undecided, no trace within depth 4
   * - ``kc_acl_merge``
     - A full tie goes to the later candidate
     - ``a_merge_result``
   * - ``kc_range_chk``
     - Upper bound excluded
     - ``a_range_hits``

Verification
============

The block is verified against one C++ transaction-level model, ``dv/model/kc_model.cpp``, written from
:doc:`interface` without reference to the RTL. The Verilator harness in ``dv/tb`` drives the top level's ports,
feeds every command to the model as it is sent, and checks every result against the table of the epoch that the
result carries. Where the model and the RTL disagree, the specification decides which one is fixed.

Every run starts from random initial state (Verilator ``--x-initial unique`` with ``+verilator+rand+reset+2``) with
the bound checker modules and their concurrent assertions enabled. A test fails on any assertion, on a mismatch, on a
receipt that differs from the model's, or when its cycle watchdog sees no progress. ``make test`` runs every case of
``dv/tests/cases/top.list`` with its seed, the unit testbenches and the model's self-test, and ends with the line
``N passed, N failed``. Cases listed in ``dv/tests/cases/known_fail.list`` are run and reported but do not fail the
target. Each of them is in the README's known-issues list.

The model keeps the tables of every epoch still in the pipe as an undo log: the EM slots and stash, the LPM routes
of each VRF and family, and the ACL rules with the place of each one. The LPM answer is the longest route of the
lookup's VRF and family that covers the address, found length by length from the longest, so it equals a linear
longest-match scan (the self-test compares the two over 3,000 random commands). The ACL answer is a scan of every
rule of the lookup's width in priority order, ties to the lower rule ID. The merged decision is then computed from
the three answers and the profile's resolution bits. Changes of an open transaction are kept apart until its
commit, which turns them into one epoch, or its abort, which undoes them.

Scoreboard checks
-----------------

* ``res_valid`` exactly 22 cycles after each accepted parse vector, with its tag, and never otherwise.
* Each record equals the model's answer for its stamped epoch. The epoch never decreases and is the committed epoch
  at entry.
* Each receipt equals the model's receipt for the command, in command order.
* Register reads, counters and interrupt bits where a test states them.

Some outcomes depend on where the LPM engine places routes, which the specification leaves open. The model then
accepts what the block reports, within these rules:

* ``lpm_source`` must be 4 exactly when the winning route has length 0, and may be 1, 2 or 3 otherwise.
  ``fwd_source`` must follow the reported value.
* ``TABLE_FULL`` of an LPM command or of ``SET_SPLIT`` is taken from the receipt, and the model leaves its table
  and split unchanged. A ``SET_SPLIT`` answered ``OK`` one epoch above the committed one has moved live
  buckets in a commit of its own, which the model then makes with no change to its routes. ``TXN_TOO_LARGE`` of an LPM route command is taken where its bucket rows could exceed the
  free rows of the log. A VRF default needs exactly one row, once per transaction.
* Every such receipt is counted, and the tests whose tables are small fail when the count is not zero.

ACL and EM placement is followed exactly, inside transactions too, so ``acl_overflow``, ``em_stash``, the
refusals for room, the refusals of ``ACL_GROUP`` and the log rows of ACL and EM commands are predicted. From a rehash
on, the model follows the EM table as a set of keys until the next reset, as :doc:`interface` allows.

Commands whose outcome the model takes from the receipt, and every command after one of them, are applied to the
model when their receipt shows. A result whose epoch the model has not reached yet is checked at that point.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it exercises
   * - ``em_basic``
     - Inserts, lookups, deletes and modifies of 72- and 144-bit keys under full lookup load.
   * - ``em_random``
     - Random inserts, deletes and modifies with random command gaps and receipt backpressure, lookups of present and
       absent keys in every cycle.
   * - ``commit_in_flight``
     - Commits while lookups of the old epoch are in the pipe.
   * - ``profile_rewrite``
     - Profile and range-checker rewrites under traffic, with the old-or-new window of the specification.
   * - ``hot_flow_same_row``
     - One flow at one lookup per cycle on the row that inserts write (same-row read share and write forwarding).
   * - ``settle_same_row``
     - Two commands in a row whose settles rewrite two slots of one row back to back.
   * - ``empty_after_commit``
     - A delete of an absent key and a malformed command right after a committing command.
   * - ``reset_mid_traffic``
     - Reset during traffic and commands, with an AXI4-Lite read, a command and a parse vector offered in the first
       cycle after ``rst_n`` rises, then the init sweep and normal operation.
   * - ``init_sweep_line_rate``
     - The init sweep under line-rate parse vectors.
   * - ``ecc_inject``
     - Single- and double-bit injection, lookup errors, counters, interrupt bits, the error log and ``UNCORRECTABLE``.
   * - ``malformed``
     - Unknown opcodes, short and long commands with resynchronisation on ``tlast``, padding bits, unbuilt opcodes.
   * - ``rcpt_backpressure``
     - A held receipt stream until the receipt queue fills and the command stream stalls.
   * - ``counters``
     - Counter snapshots against the harness's own counts.
   * - ``stash_overflow``
     - Keys forced into the same four buckets, so that inserts chain, roll back and overflow into the stash until it
       fills and ``CHAIN_TOO_LONG`` follows. Modifies with no room answer ``TABLE_FULL``.
   * - ``cuckoo_moves``
     - Families of keys that share buckets, kept near capacity so that inserts run chains and rollbacks, with lookups
       at one per cycle of exactly the entries being moved.
   * - ``cuckoo_bound``
     - ``CUCKOO_BOUND`` at 0, 1, 2 and 64, with chains placed at exactly the bound and rolled back one move short.
   * - ``rehash_traffic``
     - Rehashes of both ways under lookups and commands, with pauses on a full row and the notices.
   * - ``lpm_basic``
     - A /0 route beside /32 and /64 routes in one VRF and across VRFs, next-hop changes of routes and defaults,
       deletes that fall back to shorter routes and to the default, ``NOT_FOUND`` and ``UNSUPPORTED_MASK``.
   * - ``lpm_random``
     - 1,500 random inserts, modifies and deletes of nested routes in 48 VRFs with up to 300 routes present,
       default changes, command gaps and receipt backpressure.
   * - ``lpm_split_traffic``
     - 900 routes into one IPv4 /16 and one IPv6 /48 while lookups hit that region in every cycle, so its buckets and
       L1 entries split under traffic, then deletes of half of them.
   * - ``lpm_set_split``
     - ``SET_SPLIT`` down and up with IPv4 and IPv6 routes of 48 VRFs present, route changes between the moves and
       lookups of both families.
   * - ``acl_groups``
     - 1, 2, 4, 8 and 16 groups of 160- and 320-bit masks, some with range bits, equal priorities inside a group,
       and overflow rules above, below and level with the bank rules that match the same packet.
   * - ``acl_random``
     - Random inserts, action changes and deletes under full load, and rules that leave one epoch and come back with
       another priority in the next.
   * - ``txn_multi``
     - 60 transactions of 1 to 14 EM, LPM and ACL changes, all-or-nothing or not, under full lookup load on the flows
       that they change.
   * - ``txn_abort``
     - ``ABORT``, all-or-nothing with a failed command, ``BEGIN`` inside a transaction, ``COMMIT`` and ``ABORT``
       outside one, and two transactions of 280 one-row EM inserts against the 256-row log.
   * - ``resolve_merge``
     - 160 flows with random EM entries, routes, VRF defaults and ACL rules of every disposition, looked up with every
       setting of ``res_em_first`` and ``res_em_fallback``, and an uncorrectable EM slot under a routed flow.
   * - ``lpm_update_rate``
     - 10,000 route inserts and deletes with lookups in 75 % of cycles. It prints its cycle count and fails above
       4,000,000 cycles.
   * - ``aging_commands``
     - Never-hit static entries read through the hit window over five quiet passes (ages 0 to 3, then 3 again), then
       idle entries a few dozen steps ahead of the scan at limit 1 while commands arrive with no gap. The scan must
       keep the share stated at the top of the test, and each idle entry must be removed within it.
   * - ``aging_rehash``
     - The same share while a rehash of way A runs its rows, with idle entries at the end of bank 0, which the rehash
       reaches last. They must be removed before the rehash ends.
   * - ``hit_port_hold``
     - A 144-bit insert that compacts a row while a missing key reads another row of that sub-bank in every cycle
       but those of sparse lookups of the moved entry, so that the row write waits past the 22-cycle hit guard. The
       hit and age bits of the row must show the moved entry hit and the new key's slots clear.
   * - ``lpm_set_split_churn``
     - Ten ``SET_SPLIT`` moves between rows 1,024 and 5,600 with about 600 routes of both families in 96 VRFs and
       lookups in every cycle. A move may be refused only when a family has more routes than the buckets left to it.
   * - ``audit_live_counts``
     - Check-only audits of L2, L3 and the VRF defaults after inserts that split buckets, deletes that merge and free
       them, and a withdrawn VRF. L3 and VRF results must equal the model's digest of its routes, and the L2 live
       count the number of pivots of the allocation policy (``dv/alpm/alpm_alloc.h``) run beside the block.
   * - ``audit_repair``
     - An uncorrectable L3 slot under a route that is the default of a split pivot, and an uncorrectable L2 pivot,
       each cleared by a scrubbing audit. The route set then lacks the lost routes, no lookup forwards through a
       copied default, and both families take the routes again.

Planned tests
-------------

These cases wait for the parts that later releases add. Each one checks a rule of :doc:`interface` or a row of
:doc:`design_review`.

* A fill run that starts after heavy route deletion in another VRF (R2-1). Today it runs in the allocator model only.
* ACL layouts of unequal groups, such as 15 groups of 200 rules and one of 1,096 (R2-4).
* LPM fill at the capacity target with lookups, and ACL fill to 4,096 rules, at the top level.

Long runs
---------

``em_fill_top_72``, ``em_fill_top_144`` and ``em_fill_top_mix`` fill the EM table at the top level with random keys
of one width or an even mix, one insert per transaction, while lookups take at least 75 % of cycles. Each stops
at the first failed insert, prints the load factor (bucket slots used over 32,768) at that point and fails below
90 %. They are not in ``top.list`` and are run by name.

Unit testbenches
----------------

``dv/unit/tmem`` checks one table-memory bank against an independent bank and SECDED model: fixed lookup latency,
same-row read sharing, write forwarding, read-modify-write merging, the poison rule, injection, back-to-back writes of
one row and the init sweep over random contents. ``dv/unit/upd_em`` checks the update engine against a behavioural
table memory and its own expected model, in two builds (a full row log and a one-row log for ``TXN_TOO_LARGE``),
and looks up the key in flight at every epoch still in the pipe in every cycle.

Formal proofs
-------------

``make formal`` proves the properties listed in :doc:`formal` with SymbiYosys, on the FIFO, a small table-memory
bank, the stash and the command queues. Each property is also a concurrent assertion of a checker module, so the
simulations check it too.

Protocol models
---------------

``make model`` runs the Murphi models described in :doc:`protocol`. It needs rumur and is not part of CI.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults drawn by ``dv/mutants/draw.sh`` with ``shuf``
from the units' RTL, half of them on control lines, each with the tests that must catch it. ``make mutants`` applies
each fault that a unit testbench must catch to a copy of the tree, builds it and runs its tests there, and this is
the set that CI runs. ``make mutants-top`` does the same for the faults that only top-level tests catch. Each of those
needs its own build of the top-level harness, about 20 minutes of compilation on eight cores, so they run outside
CI. A fault that builds and is not caught, or whose run passes its wall-clock limit, fails the target unless
``dv/mutants/waivers.tsv`` waives it with a reason or ``dv/mutants/known_survivors.tsv`` lists it as a known issue.
A build that fails is never counted as caught. Rows are never redrawn. Later draws only add rows for units whose
tests have just started to pass.

Coverage
--------

``make coverage`` builds the top-level harness and the unit testbenches again with Verilator line and branch
coverage and with the cover properties of the checkers (``--coverage-line --coverage-user``, no toggle coverage).
It runs the cases of ``make test`` through ``dv/run_tests.sh``, each into its own data file, merges the files with
``verilator_coverage`` and reports every module under ``rtl/``. The checkers in ``rtl/chk`` and the testbenches are
not counted. Results are placed in ``$(BUILD)/coverage``: the merged data ``merged.dat`` and its lcov form
``merged.info``, annotated sources in ``annotate/``, the report ``report.txt`` and the uncovered points with their
source lines in ``uncovered.txt``.

The figures count Verilator's coverage points. A line point stands for one block of procedural statements or one
case item, and a branch point for one arm of an ``if`` or of a conditional operator. Continuous assignments carry no
points. A point is covered when any run of any build reaches it, so the unit testbenches and the parameterizations of
a module add up. The target fails when lines or branches fall below 90 %, when a cover property is never hit, when
a run fails, or when an exclusion matches no point or a point that was reached.

``dv/cov/exclusions`` lists code that cannot run, each entry with its file, line or line range, optionally the kind
of point (such as ``cond_else``) and the reason. It holds constant functions that run only during elaboration, arms
fixed by a parameter or by an input tied off in the only instance, and defaults of full state cases. The entries for
tied-off inputs must be removed when the feature behind them is built. Note that Verilator never counts a case item
whose only statement is a ``return``, so the items of ``settle_state`` in ``kc_em_stash`` show as uncovered although
they run.

The last measurement, with 27 points excluded, gave the figures below. Every module not listed reaches 100 % of its
lines and branches.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Module
     - Lines
     - Branches
     - Open points
   * - ``kc_em_lkp``
     - 100 % (27/27)
     - 98.1 % (51/52)
     - Lookup during a rehash
   * - ``kc_em_stash``
     - 85.0 % (17/20)
     - 100 % (15/15)
     - ``return`` case items
   * - ``kc_host_regs``
     - 95.7 % (89/93)
     - 95.6 % (65/68)
     - Unmapped addresses, register reads
   * - ``kc_tmem``
     - 100 % (15/15)
     - 90.9 % (20/22)
     - ECC count saturation
   * - ``kc_upd_ctrl``
     - 98.6 % (68/69)
     - 98.2 % (112/114)
     - Settle held by the bank
   * - ``kc_upd_em_seq``
     - 100 % (39/39)
     - 98.7 % (77/78)
     - Bound clamp
   * - ``kc_upd_rehash``
     - 92.4 % (73/79)
     - 95.2 % (80/84)
     - Rehash undo
   * - Total
     - 97.7 % (583/597)
     - 98.4 % (796/809)
     - 13 branches, 14 lines

Ten of the eleven cover properties are hit. ``c_settle_wait_bank`` in ``kc_upd_em_chk`` is not, which matches the
uncovered settle wait in ``kc_upd_ctrl``.

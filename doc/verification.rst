Verification
============

The block is verified against one C++ transaction-level model, ``dv/model/kc_model.cpp``, written from
:doc:`interface` without reference to the RTL. The Verilator harness in ``dv/tb`` drives the top level's ports,
feeds every command to the model as it is sent, and checks every result against the table of the epoch that the
result carries. Where the model and the RTL disagree, the specification decides which one is fixed.

Every run starts from random initial state (Verilator ``--x-initial unique`` with ``+verilator+rand+reset+2``) with
the bound checker modules and their concurrent assertions enabled. Each checker arms its assertions after the first
reset it has seen, and the harness checks them from the first clock edge. A test fails on any assertion, on a
mismatch, on a receipt that differs from the model's, or when its cycle watchdog sees no progress. ``make test`` runs
every case of ``dv/tests/cases/top.list`` with its seed, the unit testbenches of ``dv/tests/cases/unit.list`` and the
model's self-test, in parallel, and ends with the line ``ci: N passed, N failed``. Cases listed in
``dv/tests/cases/known_fail.list`` are run and reported but do not fail the target. Each of them is in the README's
known-issues list. A run that passes its wall-clock guard of 30 minutes is reported as a time-out and fails.

Continuous integration
----------------------

CI runs ``make ci`` on a clean clone. It runs ``lint`` beside the simulator builds, then ``test`` with ``elab`` and
``formal`` beside it at a lower priority, because the few longest runs leave most cores idle at the end, and then
``mutants``. The table says which build each check reads. ``make coverage`` runs outside CI until every cover point
is hit by a test or listed with its reason.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Target
     - Build and check
   * - ``lint``
     - Verilator ``-Wall`` and slang on the synthesis file list and on the list with the checkers, and Verible's
       format check of every file. Every waiver is in ``rtl/lint.vlt`` or inline, with its reason.
   * - ``test``
     - One build of the top-level harness and one of each unit testbench. The harness build sees the whole flat
       design, and a combinational loop (Verilator ``UNOPTFLAT``) stops it. It alone reads ``dv/tb/harness.vlt``,
       which makes the table memories public for the harness's backdoor.
   * - ``elab``
     - Yosys with ``read_slang``. Every child of ``kc_alpm`` is read as its own top. The front end elaborates it
       as one flat module, because ``read_slang`` inlines every submodule unless it is given ``--keep-hierarchy``.
       After ``proc``, ``check -assert`` fails on a combinational loop, an undriven net or a multiply driven net,
       and ``select -assert-none`` fails on any latch cell (``$dlatch``, ``$adlatch``, ``$dlatchsr``). The top is
       checked the same way with its children as black boxes, and ``kc_upd_lpm`` one level further down, with each
       of its parts read flat alone. The reads run in parallel. A flat read of the whole design needs over 10 GB
       and its loop check grows faster than the netlist, so no flat read is made. Loops through several children
       are found by the harness build above.
   * - ``formal``
     - The SymbiYosys tasks of :doc:`formal`.
   * - ``mutants``
     - Every row of ``dv/mutants/mutants.tsv``, each on its own copy of the tree with its own build of the unit
       testbench or harness that its tests need.

Runs that measure the targets are too long for CI and are listed in ``dv/tests/cases/targets.list``, which ``make
targets`` runs in parallel with a guard of four hours per run. CI runs shorter forms of the same paths with the same
checks.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Target run
     - Measures
     - Short form in CI
   * - ``lpm_update_rate_full``
     - 10,000 route inserts and deletes under 75 % lookup load, at most 4,000,000 cycles
     - ``lpm_update_rate`` with ``+commands=2000``, at most 400 cycles per command
   * - ``lpm_fill_ipv4``
     - IPv4 routes of the unit testbench's fill mode until the first ``TABLE_FULL``, at least 85 % of nominal
     - ``unit_upd_lpm``, ``lpm_vrfs``, ``lpm_split_traffic``
   * - ``lpm_fill_ipv4_top``
     - The same at the top level under lookups
     - ``lpm_vrfs``, ``lpm_nested``, ``lpm_defaults``
   * - ``em_fill_0`` to ``em_fill_2``
     - EM load factor at the first failed insert in the unit testbench, 72-bit, 144-bit and an even mix
     - ``unit_upd_em``, ``stash_overflow``, ``cuckoo_moves``
   * - ``em_fill_top_72``, ``em_fill_top_144``, ``em_fill_top_mix``
     - The same at the top level under lookups in at least 75 % of cycles
     - ``em_random``, ``cuckoo_moves``
   * - ``acl_fill_s1``, ``acl_fill_halving_s1``
     - ACL rules held at the top level under lookups, 15 groups of 200 and one of 1,096, and halving group sizes
     - ``unit_upd_acl`` (4,096 rules in the unequal 16-group layout), ``acl_layouts``, ``acl_groups``
   * - ``rehash_traffic_s1``, ``rehash_traffic_s2``
     - A 3,000-key fill with both ways rehashed under commands and lookups
     - ``rehash_pause``, ``aging_rehash``, ``em_seeds``
   * - The runs named ``*_s2`` to ``*_s5`` and ``aging_commands_s1``
     - Further seeds of the directed top-level tests, and the aging soak under back-to-back commands
     - The same tests on seed 1, and ``unit_upd_scan`` for the scan's turns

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
   * - ``em_rollback_bad_word``
     - A 72-bit insert into the eight full buckets of one row of each way, whose chain rolls back at a bound of 3
       while the word that its first move wrote reads uncorrectable. The injector is armed for slot 15 before the
       command, which only marks the chain's first row write, and again for the move's slot once that arm is taken.
       The insert must answer ``OK`` with the key in the stash, every bucket must hold its words from before the
       command, and lookups of every key of the rows and check-only audits of both rows must equal the model with
       no ``em_err`` and no uncorrectable slot. The harness reads the EM memory through its backdoor
       (``dv/tb/tb_backdoor.h``) to confirm that the move's word carries the flip. The variants use 144-bit keys
       (``_wide``), a transaction (``_txn``), a bound of 8 with the bad word at a move in the middle (``_deep``) and
       a full stash, where the insert must fail with ``CHAIN_TOO_LONG`` (``_stash_full``). The plusargs ``+wide``,
       ``+txn``, ``+bound``, ``+move`` and ``+stash_full`` change a preset.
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
   * - ``lpm_evac_audit``
     - ``SET_SPLIT`` over eight live IPv6 buckets whose move pass reads the last bucket's route word as uncorrectable
       after it has copied the others (two bits flipped through the harness's L3 backdoor,
       ``dv/tb/tb_backdoor.h``, at the first copy write). The command must answer ``UNCORRECTABLE`` with the epoch
       and split unchanged and the copy rows empty when its receipt shows. Two check-only L3 audits of the copy rows
       queued right behind it, and a later audit, must count the model's routes there (none), and a later route
       change must be answered, each within 20,000 cycles. Four rounds with random gaps, command timing and lookups
       in half the cycles, then the same move with every word whole, after which the vacated rows audit empty.
   * - ``lpm_esplit_fail``
     - An IPv4 ``LPM_INSERT`` in a 65th VRF whose pivot finds the four L2 rows of the length-0 entry full, so the
       entry splits, with an L2 injection armed for a live pivot of the split's first row write. The insert must
       answer ``UNCORRECTABLE`` with the epoch unchanged, a check-only L2 audit must count the 64 pivots of the routes
       with their digest and no uncorrectable word, a /28 into a VRF of each half must be answered ``OK`` with every
       lookup equal to the model and ``lpm_err`` clear, and the same insert with nothing armed must split the entry
       (65 pivots), each receipt within 20,000 cycles. Four rounds from reset: slot 12 with bits 109 and 113, then a
       random slot and pair, each alone and inside a transaction, with lookups in about 70 % of cycles.

Planned tests
-------------

These cases wait for the parts that later releases add. Each one checks a rule of :doc:`interface` or a row of
:doc:`design_review`.

* A fill run that starts after heavy route deletion in another VRF (R2-1). Today it runs in the allocator model only.
* RTL fills of the IPv6, many-VRF, skewed, clustered and churn route sets of the allocator model, which today are
  measured in the model only.

Long runs
---------

``em_fill_top_72``, ``em_fill_top_144`` and ``em_fill_top_mix`` fill the EM table at the top level with random keys
of one width or an even mix, one insert per transaction, while lookups take at least 75 % of cycles. Each stops
at the first failed insert, prints the load factor (bucket slots used over 32,768) at that point and fails below
90 %. They run in ``make targets``.

Unit testbenches
----------------

``dv/unit/tmem`` checks one table-memory bank against an independent bank and SECDED model: fixed lookup latency,
same-row read sharing, write forwarding, read-modify-write merging, the poison rule, injection, back-to-back writes of
one row and the init sweep over random contents. ``dv/unit/upd_em`` checks the update engine against a behavioural
table memory and its own expected model, in two builds (a full row log and a one-row log for ``TXN_TOO_LARGE``),
and looks up the key in flight at every epoch still in the pipe in every cycle. Its last phase rolls back chains of
bounds 2 to 4 whose move word, holding a 72- or 144-bit entry, is poisoned right after the move or right before the
rollback reads it, and checks every slot of the chain's rows, the new key's stash entry and that no poisoned slot is
left.

Formal proofs
-------------

``make formal`` proves the properties listed in :doc:`formal` with SymbiYosys: the FIFO, a small table-memory bank,
the stash, the command queues, SECDED at every codeword width, the ACL lane and merge winners, the L2 pivot select
and the range checkers. Each property is also a concurrent assertion of a checker module, so the simulations check it
too.

Protocol models
---------------

``make model`` runs the Murphi models described in :doc:`protocol`. It needs rumur and is not part of CI.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs. Each row is a one-line fault drawn by ``dv/mutants/draw.sh``
with ``shuf`` from the RTL of one unit of ``dv/mutants/units.tsv``, half of them on control lines, with the tests
that must catch it. ``dv/mutants/run.sh`` applies a fault to a copy of the tree, builds the simulator its tests
need there and runs them. The product tree is never changed.

``make mutants`` runs every row of the table, and CI runs it after the tests. A row whose tests are top-level tests
builds the harness in its copy and runs them on seed 1, stopping at the first failure. A unit row builds its unit
testbench and runs it. The fault goes on the recorded line, or on the only line of the file that holds the old text.
When the text has moved and is found on several lines, the row is reported as moved and its line must be updated in
the table, so that no fault lands on a line that does another job. Every Verilator build of the project puts the
generated C++ into 16 compile units and compiles them through ccache where it is installed, so a copy recompiles
only the units its fault touches. Builds of the harness and of ``unit_upd_lpm``, the two that need several GB, each
hold one of three slots (``MUTANT_HEAVY_SLOTS``). Rows drawn but not yet run once are listed in
``dv/mutants/pending.tsv`` and run with ``make mutants-pending``. They join ``make mutants`` once their first run is
recorded. Row ids given after the scope (``bash dv/mutants/run.sh build/mutants 1 all M42 M43``) run only those rows.

A row is judged as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Meaning
   * - ``KILLED``
     - A test of the row failed, by a result check, a checker assertion or the testbench's cycle watchdog.
   * - ``EQUIVALENT``
     - Every test passed and the equivalence proof ``dv/mutants/equiv/<id>.ys`` of the row succeeded on the mutated
       copy.
   * - ``SURVIVED``
     - Every test passed and no proof holds. This fails the target unless ``dv/mutants/waivers.tsv`` waives the row
       or ``dv/mutants/known_survivors.tsv`` lists it as a known issue.
   * - ``NOFAULT``
     - The row's new text is its old text, so the copy is the design. It fails the target unless the row is waived.
   * - ``TIMEOUT``
     - The run passed its wall-clock limit of 30 minutes. This fails the target and is never counted as a kill.
   * - ``NOBUILD``
     - The copy did not build. This fails the target and is never counted as a kill. The row leaves the table.
   * - ``BUILDKILLED``
     - A compiler or Verilator was killed by a signal, most often for want of memory. This fails the target and says
       nothing about the fault.
   * - ``GONE``, ``MOVED``
     - The old text is no longer in the file, or is found on several lines but not on the recorded one. This fails
       the target. A row whose line is gone leaves the table.

At most two rows may be waived, and the target fails when ``waivers.tsv`` holds more. It closes with one line that
counts the rows run, killed, proved equivalent, waived and listed as known survivors, and the failed checks.

A proof in ``dv/mutants/equiv`` is a Yosys script that run.sh starts in the mutated copy, beside an untouched copy
of the RTL in ``gold_rtl``. For a fault in combinational code the script matches the two copies of the module net by
net and proves every match with ``equiv_make``, ``equiv_simple`` and ``equiv_induct``. For the reset value of a flop
that is written before it is read, the script builds a miter of the two copies that asserts equal outputs, equal
values of every other register and equal values of the mutated flop wherever it is read, and proves the assertions
by temporal induction from reset with ``sat -tempinduct``. Flops without a reset start with the same value in both
copies. Where the mutated value leaves the module through a port, a second proof covers the reader: a miter or a
check over the reading module shows that it reads the port only when the two copies agree, and the two proofs
together give equal behaviour of the block in every cycle by induction over the cycles. The scripts of M13, M18,
M19, M38, M41, M50, M52, M56 and M60 were also run against a fault that changes behaviour, and each fails on it. That of
M11 was not.

Rows are never redrawn and ids are never reused. A later draw only adds rows, either for units that have none or,
given a unit, a class and a count (``bash dv/mutants/draw.sh em control 1``), on lines of that unit that no row
holds yet, with a seed numbered by the rows that the unit and class already have. New rows are listed in
``dv/mutants/pending.tsv``, and the table is committed before any of them is run.

Table history
~~~~~~~~~~~~~

Rows that left the table, and rows added for them:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - History
   * - M04, M26, M29
     - The error counters and events of the table memories moved into the shared report module
       ``kc_tmem_ecc_rpt``. The same three faults went onto the lines that now do that job as M31, M32 and M33.
       M04 had been killed on its first run. M26 and M29 have no recorded run of their own.
   * - M12, M16
     - Killed on their first run (the first release's record: 17 of the 22 rows then drawn killed, M08 and M13
       waived, M11, M18 and M19 open), then left the table when their lines in ``kc_resolve.sv`` and
       ``kc_upd_ctrl.sv`` were rewritten.
   * - M46
     - Drawn on the end test of the entry split's walk and never run. The walk moved into ``kc_upd_lpm_heavy``,
       where the same test is the ``step_c`` line, and the same fault (the test of ``zero_c`` inverted) was added
       there as M61.
   * - M56
     - Drawn on the overflow array's compare loop in ``kc_acl_ovf.sv``. The compare moved to ``kc_acl_ovf_cmp``
       before the row's first run, and the runner then put the fault on the nearest loop with the same text, the
       payload write loop, which is where M56 has run since (its recorded line now says so). The same fault on the
       compare loop was added as M60.
   * - M08
     - Plants no fault, because the draw script matched the operator on the indented line but not on its stripped
       text. The row is kept and waived, and M59 was drawn for the exact-match unit in its place.

No row that survived its tests has left the table.

Rows not killed
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Row
     - Verdict
     - Reason
   * - M08
     - Waived
     - The row plants no fault (above).
   * - M11
     - Proved equivalent
     - ``M11.ys``. The extra iteration of the request loop writes past the eight banks, so no request changes.
   * - M13
     - Proved equivalent
     - ``M13.ys``. ``res_tag`` differs only from reset until the first result, and the specification gives it only
       with a result. The proof compares every other output in every cycle and ``res_tag`` from the first result on.
   * - M18
     - Proved equivalent
     - ``M18.ys``. The two extra iterations read above the four slots of the mask and are overwritten by the first
       set bit below them.
   * - M19
     - Proved equivalent
     - ``M19.ys``. A miter of the two copies of ``kc_upd_em_plan`` (``kc_upd_em_plan_miter.sv``) proves that every
       output but ``add_lane`` and every register but ``dec_add_lane_q`` agree in every cycle, and that these two
       agree once a decision or the end of a chain has loaded the plan. Until then no add mask is set, so
       ``add_bucket`` agrees as well. A proof over the whole ``kc_upd_em`` (``kc_upd_em_loaded_check.sv``) shows that
       the plan has been loaded whenever the sequencer is in ``EM_PLAN``. The only reader of ``add_lane`` is
       ``clr_loc_q`` in ``kc_upd_em``, loaded at ``apply_start`` in ``EM_PLAN``.
   * - M38
     - Proved equivalent
     - ``M38.ys``. ``scan_fresh`` is set by the grant of every step before a step read uses it.
   * - M41
     - Proved equivalent
     - ``M41.ys``. A miter of the two copies of ``kc_hitmem`` (``kc_hitmem_miter.sv``) proves that every output and
       register agrees in every cycle, except ``hit_wr_scan`` and ``hitmem_scan_rvalid``, which agree from the second
       cycle after reset. The hit-bit array is cut out of both copies and its read data left free but equal, which
       is sound because that data is a register of inputs the miter proves equal and of contents that start equal.
       A second miter (``kc_upd_scan_rvalid_miter.sv``) proves that two copies of ``kc_upd_scan`` whose read valids
       differ only in reset and the first cycle after it agree in every output and register. ``kc_upd_scan`` is the
       only reader of the flag in ``kc_alpm`` and shares its reset. The checkers read it too, but only while their
       assertions are off, and their state does not change.
   * - M52
     - Proved equivalent
     - ``M52.ys``. The extra iteration of the pair loop reads and writes past the last pair.
   * - M45
     - Survives, listed
     - The entry split's walk also counts the valid pivots in the read data of a bank the entry does not use. The
       pivots that move are chosen again from the entry's own rows, so lookups stay correct, and only the node can
       differ. That needs an entry with fewer than four full rows to split because every bank it does not use is down
       to the reserve of 8 free rows, while the read data of such a bank still holds valid pivots from an earlier
       read. Building that state takes over 150 L1 entries holding rows of one bank, which no unit case does, so the
       row is listed in ``dv/mutants/known_survivors.tsv``.
   * - M48
     - Survives, listed
     - The extra iteration writes ``avail`` of ``kc_upd_lpm_emerge`` one past its last bank, and the front end drops
       such a write. The row is believed equivalent, but no proof holds yet: ``equiv_simple`` on the module ran out
       of memory even after ``opt_merge``.
   * - M50
     - Proved equivalent
     - ``M50.ys``. The extra iteration reads past the 512 L1 entries and writes past the end of the covered-entry
       bits, so no entry is marked and no write changes. ``equiv_simple`` proves every output and register of
       ``kc_upd_lpm_l1def`` in about 21 minutes, close to the runner's limit of 30, so the row is also listed in
       ``known_survivors.tsv`` to be reported as a known survivor if the proof is cut off. The script fails on a
       fault in the compare of the same loop (``>`` made ``>=``), leaving the 512 covered bits unproven.
   * - M49
     - Survives, listed
     - The L1 default length written when a delete leaves an entry with no default is all ones instead of zero. The
       readers found (the lookup, the entry split and merge, the default sweep) look at the length only while
       ``def_valid`` is set, but no proof covers every reader yet.
   * - M56
     - Proved equivalent
     - ``M56.ys``. The extra iteration of the payload write loop writes entry 256, which does not exist, and the
       front end drops a write past the end of an unpacked array. The script merges the identical cells of the two
       copies with ``opt_merge`` before ``equiv_simple``, which takes each pair of matched registers as starting
       equal, and covers every output and register of the 256 entries.
   * - M60
     - Proved equivalent
     - ``M60.ys``. The extra iteration of the leaf loop of ``kc_acl_ovf_cmp`` reads entry 16 and writes leaf 16,
       neither of which exists at the 16 entries that ``kc_acl_ovf`` gives each compare block. The proof takes the
       first compare block from ``kc_acl_ovf`` and compares the two copies with a SAT miter in which an undefined bit
       counts as a difference.

Coverage
--------

``make coverage`` builds the simulators of ``make test`` again in ``$(BUILD)/coverage`` with Verilator line and
branch coverage and with the cover properties of the checkers (``--coverage-line --coverage-user``, no toggle
coverage), runs the cases of ``make test`` there, each run writing its own data file into
``$(BUILD)/coverage/cov/data``, merges every ``.dat`` file of that folder with ``verilator_coverage`` and places the
results in ``$(BUILD)/coverage/cov``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - File
     - Contents
   * - ``merged.dat``
     - All runs merged, in Verilator's format
   * - ``merged.info``
     - The same data in lcov form
   * - ``annotate/``
     - Annotated sources
   * - ``report.txt``
     - Lines and branches per module, the verdict and the count of every cover property
   * - ``uncovered.txt``
     - Every point not reached and not excluded, with its source line

The upd_em testbench ends with a DPI call of ``exit``, which never returns to the main that Verilator generates, so
every unit testbench of a coverage build uses the main in ``dv/cov/kc_cov_main.cpp``, which writes the data at
exit.

The figures count Verilator's coverage points of every module under ``rtl/``. The checkers in ``rtl/chk`` and the
testbenches are not counted. A line point stands for one block of procedural statements or one case item, and a
branch point for one arm of an ``if`` or of a conditional operator. Continuous assignments carry no points. A point
is covered when any run of any build reaches it, so the unit testbenches and the parameterizations of a module add
up. The target fails when the folder holds no data file, when lines or branches fall below 90 %, when a cover
property is never hit and not listed, or when an exclusion matches nothing or matches a point that was reached.

``dv/cov/exclusions`` lists code that cannot run, each entry with its file, line or line range, optionally the kind
of point (such as ``cond_else``) and the reason. It holds constant functions that run only during elaboration, arms
fixed by a parameter or by an input tied off in the only instance, and defaults of full state cases. The entries for
tied-off inputs must be removed when the feature behind them is built. Lines that start with ``cover`` list a cover
property, by name or by ``file:line``, that no run can reach, with the reason. Note that Verilator never counts a
case item whose only statement is a ``return``, so the items of ``settle_state`` in ``kc_em_stash`` show as
uncovered although they run.

Cover points
~~~~~~~~~~~~

The test plan's cover points are the cover properties of ``rtl/chk/kc_cover.sv``, bound at the top by
``rtl/chk/kc_cover_bind.sv``. The module carries the width and family bits of each lookup from the key builder to
the result port, and its assertion ``a_cover_line_aligned`` checks that this delay line stays in step with
``res_valid``. The other checkers add their own cover properties to the same report.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Properties
     - Event
   * - ``c_lpm_*_ipv4``, ``c_lpm_*_ipv6``
     - The LPM answer at the result port comes from a route (``route``), a pivot default (``pivot_default``), an L1
       default, a VRF default or is a miss, for each family.
   * - ``c_acl_bank_*``, ``c_acl_overflow_*``
     - The ACL winner is a bank lane or the overflow array, for 160- and 320-bit keys.
   * - ``c_acl_tie_lanes``, ``c_acl_tie_bank_overflow``
     - Two hitting lanes, or the bank winner and the overflow winner, have equal priority, so the rule ID decides.
   * - ``c_em_bucket_*``, ``c_em_stash_*``
     - An EM hit in a bucket or in the stash, for 72- and 144-bit keys.
   * - ``c_chain_*``, ``c_rollback_*``
     - A cuckoo chain is placed after one, two, more than two moves, exactly ``CUCKOO_BOUND`` moves or 64 moves. A
       rollback starts at the bound, or short of it because no entry can be moved.
   * - ``c_rb_word_bad``
     - A rollback step from a depth of 2 or more reads the word of a move as uncorrectable, so only the chain's copy
       holds the entry it puts back.
   * - ``c_txn_rows_*``, ``c_txn_abort_rows``
     - A commit settles 1, 2 to 16, 17 to 255 or all 256 log rows. An abort undoes at least one row.
       ``TXN_TOO_LARGE`` is counted with the receipts.
   * - ``c_rcpt_*``
     - Each of the nine receipt codes is sent.
   * - ``c_err_lookup_*``, ``c_err_settle_*``, ``c_err_abort_*``
     - An uncorrectable word of the EM, L2, L3, VRF or ACL table is read by a lookup, by a settle walk or by an
       abort walk.
   * - ``c_res_*``
     - Each precedence case of the resolver: deny and trap over a forwarding answer, a redirect over EM and over
       LPM, EM first, LPM over EM, EM alone, fallback to LPM after an EM miss and no fallback, LPM after an
       uncorrectable EM slot, LPM with EM disabled, a permit with no forwarding answer, no answer at all, and a
       lookup during the init sweep.

No merged measurement of this release has been taken yet, so neither the module figures nor the counts of the
cover properties are given here. The first run of ``make coverage`` on the data of a full ``make test`` gives both
in ``report.txt``. Cover properties that it reports as never hit must be closed by a test or listed in
``dv/cov/exclusions`` with their reason.

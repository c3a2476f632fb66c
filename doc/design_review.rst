Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, each working concrete cases through it
step by step. Every fault they could show is listed here with its fix and the test or run that covers it. A second
review of the plan added the cases R2-1 to R2-5, and the allocator and placement models added CR-1 and CR-2. A review
of the code after the fourth landing added CR-4 to CR-13, a review of the paths that free ALPM rows added CR-14, and
a review of every path on which a command writes and then fails added CR-15. A row whose test is not written yet, or
whose test still fails, says so, and the README's known-issues list carries it.

.. list-table::
   :header-rows: 1
   :widths: 7 37 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A rehash clears a row's old slots into stash copies and then cannot place one entry. It either never yields, or
       a delete of a moved key marks only the stash copy and the new copy comes back when the cursor advances.
     - high
     - Rehash writes new-generation copies of every old entry of the cursor row, advances the cursor, waits a drain
       and only then clears the old copies. A failed placement erases the unreachable copies and pauses at the row
       boundary. Rehash uses no stash copies.
     - ``rehash_traffic``, ``rehash_pause`` (a pause on a full bucket pair, resumed by deletes), ``dv/unit/upd_em``
       (pause on a full row and resume).
   * - DR-2
     - With one row per way, 144-bit keys form a two-choice table of two-entry buckets whose load limit is about
       89.7%, below the 90% fill target.
     - high
     - Each seed gives a row and two banks of its way, four candidate buckets per key. Narrow entries are compacted
       inside a row to free an aligned pair.
     - ``em_fill_0``, ``em_fill_1``, ``em_fill_2`` (99.7%, 98.4% and 95.9% at the first failure), ``em_basic``,
       ``stash_overflow``, ``dv/unit/upd_em`` (compaction).
   * - DR-3
     - An insert into a row with an uncorrectable neighbour re-encodes the mis-decoded neighbour with valid check
       bits, so lookups return a clean wrong entry.
     - high
     - Unchanged slots are written back corrected when correctable and as their raw codeword when uncorrectable.
       Only the audit clears an uncorrectable slot. A copy to another row never takes an uncorrectable word.
     - ``tmem`` unit test (poison and write-back cases), ``ecc_inject``, ``ecc_neighbour`` (a correctable and an
       uncorrectable neighbour through rewrite, settle and abort), ``ecc_txn``, ``audit_digest`` (the scrub),
       ``dv/unit/upd_lpm`` (``case_evac_flip``, the copies of an evacuation).
   * - DR-4
     - A sorted overflow array shifts entries, so settle and abort rewrite the wrong index and a lookup reads fields
       of a shifted rule. A reused stash entry has the same hazard.
     - high
     - Overflow entries stay at fixed positions and a pipelined tree picks the winner. Flop arrays are settled in
       parallel. A lookup samples every field of a flop entry in the cycle that compares it.
     - Stash: ``em_random``, ``stash_overflow``. ACL overflow array: ``dv/unit/acl_lkp`` (settle and abort under
       traffic), ``dv/unit/upd_acl``, ``acl_groups``.
   * - DR-5
     - A single hot flow keeps one sub-bank busy, so the init sweep after a reset in mid-traffic never ends, and a
       write to that row never gets a grant.
     - high
     - The lookup pipe reads no table memory during the sweep. A maintenance read of the row a lookup reads shares
       that read, and a maintenance write to it takes the port and forwards its data to the lookup.
     - ``init_sweep_line_rate``, ``hot_flow_same_row``, ``reset_mid_traffic``, ``tmem`` unit test.
   * - DR-6
     - A standalone delete of an unknown key commits before the previous transaction has settled, so three epochs
       are in the pipe and parity tags invert.
     - high
     - No command starts before the previous settle ends. A command that changed nothing does not raise the epoch.
     - ``empty_after_commit``, Murphi model ``kc_commit.m``.
   * - DR-7
     - Settle reads one row for two pending slots back to back. Both reads return the old row and the second write
       undoes the first.
     - high
     - The log lists rows and settle rewrites every pending slot of a row in one read-modify-write. The maintenance
       path holds a read of a row with a write in flight.
     - ``settle_same_row``, ``tmem`` unit test (back-to-back writes of one row), Murphi model ``kc_pipe.m``.
   * - DR-8
     - A cuckoo move's stash copy is still live when the next command deletes the key, so one copy survives.
     - high
     - Every move copy is freed, one drain after the move, before the next command starts.
     - Murphi model ``kc_commit.m``, ``cuckoo_moves``, ``dv/unit/upd_em`` (every copy empty before the plan).
   * - DR-9
     - Hit and age updates and profile writes on single-port memories starve a hot flow's hit updates and never get
       a cycle for profile writes.
     - high
     - Hit/age arrays and key profiles use one-read one-write register files. Hit sets come first through a
       forwarding read-modify-write pipe, and the aging scan waits.
     - ``profile_rewrite``, ``counters`` (``HIT_DROPS``), ``dv/unit/upd_scan`` (a starved scan ages nothing),
       ``dv/unit/upd_em`` (aged deletes from a scan stand-in), ``dv/unit/hitmem``.
   * - DR-10
     - One L1 entry per VRF and family exhausts the 512 L1 entries at about 0.5% of capacity with many VRFs.
     - high
     - The LPM key is VRF then address, and L1 pivots shorter than the VRF span several VRFs. The split policy is
       tried in a C++ allocator model first (:doc:`alpm_policy`).
     - ``make alpm-policy``: 103.4 to 105.4% of nominal with 1,024 VRFs, every set at or above 93.3%. In the RTL,
       ``lpm_vrfs`` (hundreds of VRFs sharing L1 entries, with L1 entry splits under lookups) and the unit
       testbench's IPv4 fill (135,896 routes, 103.7% of nominal).
   * - DR-11
     - One stage held the L2 ECC check, pivot compare, 32-way select and L3 address, about 4.5 add delays against 2.
     - medium
     - L2 gets four stages, L3 four, the fallback and resolver three. The latency is 22 cycles.
     - Latency check in every top-level test, ``dv/unit/lpm_lkp``. L2 is read in stage 9 with data in stage 12, L3 in
       stage 14 with data in stage 17, and the LPM result is registered in stage 19. Not yet timed.
   * - DR-12
     - The fill and update-rate runs need 24 to 28 million cycles, which do not fit the CI time as one serial job.
     - medium
     - Fill inserts are batched in large transactions, target runs are parallel make jobs, and the model keeps an
       undo log per epoch.
     - Undo log: every top-level test. EM fill runs: ``em_fill_0`` to ``em_fill_2``. ACL fills under lookups:
       ``acl_fill``, ``acl_fill_halving``. LPM: ``lpm_fill_ipv4`` (unit testbench, batches of 64 inserts) and
       ``lpm_update_rate`` (905,862 cycles for 10,000 route commands under 75% lookup load). The LPM fill run
       needs about an hour and is a listed known failure for its run time.
   * - DR-13
     - Sixteen one-bank ACL groups of 256 rules overflow about 800 rules into a 256-entry array.
     - medium
     - ACL banks hold 8,192 slots for 4K rules, now as 32 banks of 64 rows (CR-2). The specification states capacity
       per group layout.
     - ``make acl-placement`` (every layout holds 4,096 rules), ``dv/unit/upd_acl`` (a fill of 4,096 rules in 15
       groups of 200 and one of 1,096), ``acl_fill`` (the same layout at the top level, first refusal at rule 5,647),
       ``acl_fill_halving``.
   * - R2-1
     - After heavy route churn every L1 entry holds one route, so routes of a new VRF fall under one VRF-spanning
       entry and fail with table full at about 1,000 routes.
     - high
     - Underfilled buckets and L1 entries merge into their parents on delete by the same copy-on-write
       (:doc:`alpm_policy`). In the allocator model the emptied-churn case merged 267 L1 entries down to 1 and the
       second VRF then filled to 103.9% of nominal.
     - ``make alpm-policy`` (emptied-churn set), ``dv/unit/upd_lpm`` (bucket and L1 entry merges). The emptied-churn
       set itself is run in the allocator model only.
   * - R2-2
     - A cuckoo chain leaves an entry only in the stash while its old slot is overwritten. With the stash compared
       one stage before the row read, a lookup can find it in neither place.
     - high
     - The stash is compared in the cycle after the bucket read, which sees the stash as it was at the read's clock
       edge, so stash and buckets form one snapshot.
     - Murphi model ``kc_pipe.m`` (the earlier compare fails there), ``cuckoo_moves``.
   * - R2-3
     - The audit clears an uncorrectable route slot, but defaults copied from that route keep forwarding part of its
       range after the route is withdrawn.
     - high
     - Clearing a route slot must recompute every default that could have come from its bucket and publish the
       change in one commit. Until the ALPM engine can do that, the audit reports an uncorrectable L3 or L2 word and
       leaves it as stored.
     - ``audit_digest`` (uncorrectable words counted), ``dv/unit/upd_audit`` (L2 and L3 left as stored). The clearing
       and recompute are specified in :doc:`interface` (Clearing LPM words) and not built, so ``audit_repair`` fails
       and is listed.
   * - R2-4
     - With 16 groups of one bank each, unequal groups (15 of 200 rules and one of 1,096) cannot hold 4K rules.
     - medium
     - 32 banks of 64 rows given to groups in proportion to their rules (CR-2).
     - ``make acl-placement`` (15 groups of 200 and one of 1,096 hold 4,096 rules with 117 in the overflow array),
       ``dv/unit/upd_acl``.
   * - R2-5
     - A parse vector offered while the reset synchronizer still holds the pipe is lost without a sign, and the plan
       both allows and forbids AXI4-Lite status reads during the init sweep.
     - medium
     - The ``pv_ready`` output shows when the pipe leaves reset, and ``pv_valid`` is ignored before. Reads of
       ``ID``, ``VERSION`` and ``STATUS`` are accepted during the sweep and every other AXI4-Lite access waits.
     - ``reset_mid_traffic``, ``reset_first_cycle`` (an access, a command and a parse vector in the first cycle after
       reset and after the sweep).
   * - CR-1
     - The allocator model fills one uniform VRF behind 1,000 routes of another VRF to 85.0% of nominal and 4,000
       skewed VRFs to 83.5%, because an L1 entry's fixed pair of L2 buckets caps it at 32 pivots.
     - high
     - L2 becomes four banks of 320 rows, and an L1 entry owns 1 to 4 rows (16 to 64 pivots), one pointer per bank,
       read together and allocated by need.
     - ``make alpm-policy`` (every set at or above 93.3%), ``dv/unit/lpm_lkp`` (64-way select over four rows).
   * - CR-2
     - Sixteen ACL groups of unequal size cannot hold 4,096 rules in 16 banks of 512 slots, because each group gets
       exactly one bank.
     - high
     - 32 banks of 64 rows, given to groups in proportion to their rules. The two banks of a lane reduce to a lane
       winner before the 17-way merge.
     - ``make acl-placement``, ``dv/unit/acl_lkp``, ``dv/unit/upd_acl``.
   * - CR-4
     - ``SET_SPLIT`` toward a row that holds a live bucket of the other family answers ``TABLE_FULL``, so the split
       can move only over free rows.
     - high
     - Outside a transaction the live buckets of the rows that change family are copied to free buckets of their
       family, the L2 rows naming them are copied with the new pointers, and the L1 entries take the new rows in a
       commit of the move's own. The old buckets are freed at settle, and only then does the split move.
       ``TABLE_FULL`` with every table unchanged when the other rows cannot take the buckets. Inside an open
       transaction the split still moves only over free rows. A pivot or bucket slot that turns uncorrectable
       between the two passes fails the command, and the move pass takes back its next versions and frees its
       copies, which are written empty before the command answers.
     - ``lpm_set_split`` and ``lpm_set_split_churn`` (both seeds), ``dv/unit/upd_lpm`` (``case_evac``, 9
       evacuations moving 41 buckets under lookups, and ``case_evac_flip``, a route word and a pivot made
       uncorrectable between the passes, which the RTL before the mend answered ``OK``, with the tables checked in
       the cycle of the answer), ``lpm_split_evac`` (both seeds, a planted live bucket in the way of each of its six
       moves), ``lpm_evac_audit`` (a move pass that fails after seven copies, with audits of the copy rows queued
       behind it).
   * - CR-5
     - No full-design timing exists. Flat synthesis ran out of memory, the per-child run did not finish, and the ACL
       lookup stayed in logic mapping for over an hour.
     - high
     - Hierarchical mapping in the flow (each module mapped alone), and the wide compare arrays of the ACL overflow
       array and of the ACL update engine split into blocks.
     - ``make synth`` (five of 22 children timed, every one with positive setup and hold slack, :doc:`physical`).
       The other children, the top and the linked timing are not run.
   * - CR-6
     - CI took 70 minutes on 8 cores, and one job waited 30 minutes for a known time-out.
     - high
     - The fills, the full update-rate run, the three longest directed runs and the second seeds of the directed
       tests move to ``make targets``, with short forms in CI. ``make ci`` runs lint beside the simulator builds and
       elab and formal beside the simulations. ``make elab`` reads each child alone. Cold code is compiled at
       ``-O0``, and the harness front end exits before its C++ is compiled.
     - ``.ci/run`` (time in the README).
   * - CR-7
     - A compaction hands the hit-bit move over before its row write. If that write waits for its port more than 22
       cycles, a late hit of the moved entry lands in the slot of another key.
     - high
     - The move is handed over when the row write is reported done, and a checker asserts it.
     - ``dv/unit/upd_em``, ``hit_port_hold`` (a lookup stream on the compacted row's sub-bank holds the port past 22
       cycles; it failed on the old RTL and passes on both seeds).
   * - CR-8
     - The aging scan takes no step while a rehash runs or while commands arrive back to back.
     - medium
     - A due step gets a turn at the next boundary between commands or rehash rows. The specification states the
       bound of one pass.
     - ``dv/unit/upd_scan``, ``dv/unit/upd_em`` (passes under back-to-back commands and during rehashes, age
       saturation at 3), ``aging_commands``, ``aging_rehash``.
   * - CR-9
     - L2 rows and L3 buckets freed by a settle keep their old contents, so ``AUDIT`` counts 38 live pivots where 20
       are reachable.
     - medium
     - A settle or abort writes every L2 row and L3 bucket freed by its transaction empty, before the next command
       starts.
     - ``dv/unit/upd_lpm`` (live words counted against its model after every settle and abort), ``audit_digest``
       (20 live pivots), ``audit_live_counts``. The clearing of uncorrectable words is R2-3.
   * - CR-10
     - The update rate was measured on a table of 2,000 to 6,000 routes, and the RTL fill once, on one IPv4 set.
     - medium
     - RTL fills of every route set of the allocator model, and the update rate on a table filled to at least 80 %
       of nominal.
     - Not done. ``make targets`` holds the IPv4 fills of the unit testbench and of the top level and the full
       update-rate run, none of them run on this release.
   * - CR-11
     - The harness ignores assertion failures in the first two clock edges after power-up, so a real failure there
       is hidden.
     - low
     - Every checker arms its assertions only after a reset it has seen, and the harness checks assertions from the
       first edge.
     - ``em_basic``, ``reset_first_cycle`` and ``reset_mid_traffic`` with ``+verilator+seed+1`` to ``4``, and
       ``em_basic`` and ``lpm_evac_audit`` with ``+verilator+seed+6`` and ``7``.
   * - CR-12
     - The heavy-path walk is written twice, the ``kc_hitmem`` checker bind three times, and four files pass 600
       lines.
     - low
     - One parameterised walk (``kc_upd_lpm_heavy``), one bind file, and the controller and the rehash engine split
       by function. ``kc_upd_lpm.sv`` and ``kc_upd_lpm_plan.sv`` are still over 600 lines.
     - Unit and top-level tests of the split modules.
   * - CR-13
     - The ACL update engine compares value, mask and rule ID of all 256 overflow entries in one cycle.
     - medium
     - The find scans 16 entries a cycle.
     - ``dv/unit/upd_acl``, ``acl_groups``, ``acl_random``, ``acl_layouts``.
   * - CR-14
     - An ``LPM_INSERT`` splits its full L1 entry, and a word it reads as it starts again on the split entries is
       uncorrectable (the first L2 row the split writes, or its bucket read again). It fails with ``UNCORRECTABLE``
       and no change, and nothing commits or aborts the split. The next commit of any command makes it current.
     - high
     - The insert takes the split back before it answers. Both L1 entries are written back (the new one empty), the
       old entry's private rows are rewritten from the words the split read, the rows of both packs are freed, the
       private rows taken again and the committed rows kept. Outside a transaction the freed rows are written empty
       before the answer.
     - ``unit_upd_lpm_esplit_fail``, ``unit_upd_lpm_esplit_fail_txn``, ``unit_upd_lpm_esplit_fail_bucket``,
       ``lpm_esplit_fail``.
   * - CR-15
     - A cuckoo chain is rolled back from a depth of 2 or more while the word that one of its moves wrote reads
       uncorrectable (the move's row write took an armed injection, or the word went bad since). The rollback took
       the displaced entry that it puts back from that word, so it wrote the decoded bits to the entry's old place as
       a valid entry with fresh ECC, and a committed key was lost or changed without ``em_err``.
     - high
     - The chain keeps a copy of every displaced entry beside its path (``kc_upd_cuckoo``, in a RAM wrapper), and
       each rollback step puts the entry back from that copy. The rollback's write also rewrites the bad word, so no
       uncorrectable slot is left and the insert answers as after any other rollback. The checker
       ``kc_upd_em_rb_chk`` compares copy and word in every rollback step whose word reads clean.
     - ``em_rollback_bad_word`` and its ``_wide``, ``_txn``, ``_deep`` and ``_stash_full`` variants (an armed
       injection on a move's write), and ``dv/unit/upd_em`` (a move's word poisoned right after the move or right
       before the rollback reads it, at bounds 2 to 4, with 72- and 144-bit entries). The top-level runs and the unit
       cases at bounds 3 and 4 fail on the RTL before the fix.

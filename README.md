# Kallichore-ALPM

Kallichore-ALPM (`kc_alpm`) is an ingress lookup engine for a switch pipeline. For every parse vector it performs an
exact-match, a longest-prefix and an ACL lookup, one parse vector per cycle at 400 MHz, and returns one action record
after a fixed latency of 22 cycles. The tables live in SRAM with SECDED on every word, and a host changes them through
an ordered command stream in versioned transactions, so a lookup always sees the tables of exactly one committed
epoch.

Every lookup engine and every maintenance function of the first release is in RTL and wired into the top level: key
builder, exact match, ALPM, ACL, the result merge, multi-command transactions, idle aging with a guaranteed share of
the maintenance ports, `AUDIT` with scrub, hit bits for the EM and ACL tables, and `SET_SPLIT` with evacuation of live
buckets. What is not finished for release 1.0 is in [Known issues](#known-issues): the audit's clearing of
uncorrectable ALPM words, the synthesis of `kc_upd_lpm`, the timing of `kc_tmem_acl` and of the linked design, the
layout of 18 children, and the RTL fills of most route sets.

## Block diagram

```
 pv_valid/pv_data/pv_profile/pv_tag                                          res_valid/res_tag/res_record
        |                                                                                  ^
        v                                                                                  |
 +-------------+  EM key   +------------+ EM result (s13)                         +----------------+
 | kc_keybld   |---------->| kc_em_lkp  |---------------------------------------->| kc_resolve     |
 |  profiles,  |           | kc_em_stash|                                         |  merge, s20    |
 |  16 range   |  LPM key  +------------+  +-----------+ LPM result (s19)         |  output, s21   |
 |  checkers   |-------------------------->| kc_lpm_l1 |------------------------->|                |
 |             |                           | kc_lpm_lkp|                          |                |
 |             |  ACL key                  +-----------+  +-----------+ ACL (s19) |                |
 |             |----------------------------------------->| kc_acl_lkp|---------->|                |
 +-------------+                                          | kc_acl_ovf|           +----------------+
                                                          +-----------+                   |
   lookup ports:  kc_tmem (EM, 8 banks)  kc_tmem_lpm (L2, L3, VRF)  kc_tmem_acl (32 banks)  kc_hitmem
   maintenance ports:        ^                      ^                       ^
                             |                      |                       |
 +-------------+  commands  +--------------------------------------------------------------+
 | kc_host_cmd |----------->| kc_upd_ctrl: kc_upd_cmd (beats), kc_upd_txn (epoch, log,      |
 | AXI4-Stream |<-----------|   drain, settle, abort), dispatch, receipts, scan turns,      |
 +-------------+  receipts  |   kc_upd_em, kc_upd_rehash, kc_upd_lpm, kc_upd_acl            |
                            +--------------------------------------------------------------+
                            | kc_upd_audit (digest, scrub) | kc_upd_scan (aging) -> kc_hitmem |
                            +--------------------------------------------------------------+
 +-------------+
 | kc_host_regs|  AXI4-Lite registers, profile window, 64-bit counters, error log and injection, irq,
 +-------------+  EM and ACL (kc_acl_hit) hit-bit windows
```

## Features

- Parse vector in, action record out at a constant 22 cycles, no backpressure, `pv_ready` after reset.
- 64 run-time key profiles written through a register window in one cycle; EM keys of 72 or 144 bits, LPM keys of
  VRF plus IPv4 or IPv6/64, ACL keys of 160 or 320 bits carrying 16 port-range checker bits.
- Exact match: two ways of four banks, four candidate buckets per key from a seeded CRC-32C hash with a nonlinear
  mixer, 144-bit entries in aligned slot pairs, a 64-entry stash, compaction, cuckoo chains with stash-protected moves
  and rollback, and a background `REHASH` of one way to a new seed.
- ALPM lookup: 512-entry flop pivot array compared in one cycle, L1 entries owning 1 to 4 L2 rows of 16 pivots in
  four banks, a 64-way pivot select, 16-route L3 buckets (two IPv4 buckets or one IPv6 bucket per row), a versioned
  VRF default table, and the fallback route, pivot default, L1 default, VRF default.
- ALPM updates: `LPM_INSERT` and `LPM_DELETE` for both families and every length (length 0 in the VRF default table),
  copy-on-write of L2 rows, in-place pending L3 slots, free-row and free-bucket bitmaps, bucket splits at the
  policy's trie node by one heavy-path walk, L1 entries taking up to four L2 rows, L1 entry splits and merges,
  VRF-spanning L1 entries with one root pivot per VRF, pivot and L1 defaults for covering routes, bucket merges and
  frees, and rows and buckets freed by a transaction written empty at its settle or abort.
- `SET_SPLIT` outside a transaction evacuates the live buckets of the rows that change family by copy-on-write and
  swaps their pivots in a commit of its own, then moves the split at settle. Inside an open transaction the split
  moves only over free rows.
- ACL: 32 hashed banks of 64 rows assigned to up to 16 run-time groups by `ACL_GROUP`, a 256-entry flop ternary
  overflow array at fixed positions, lane winners and a 17-way priority merge (ties to the lower rule ID),
  `ACL_INSERT` and `ACL_DELETE` with k-choice placement by the least loaded row and an overflow find that scans 16
  entries a cycle.
- Result merge: per-profile choice between the EM and LPM results, the ACL action (permit, deny, redirect, trap,
  copy to CPU, class) applied over it, and the source of the forwarding result in the record.
- Transactions: `BEGIN` (with all-or-nothing), any mix of EM, LPM and ACL commands, `COMMIT` and `ABORT`, a 256-row
  transaction log with `TXN_TOO_LARGE`, one-cycle commit, drain, row-based settle and abort, flop arrays settled in
  parallel.
- Idle aging: a scan over the EM hit and age bits whose due step gets a turn between commands and rehash rows, so one
  pass ends within the bound that `doc/interface.rst` states under any command load. An idle non-static entry is
  deleted in a transaction of its own and reported in an `AGED` receipt that carries its key. Hit and age bits follow
  entries moved by cuckoo chains, compaction (after its row write) and the rehash.
- `AUDIT` of any table over a row range: CRC-32 digest sum of the live entries, live, corrected and uncorrectable
  counts in a two-beat receipt, with corrected words rewritten and uncorrectable EM, VRF-default and ACL words
  cleared.
- ACL hit bits per bank slot and overflow entry, read 32 at a time through a register window.
- Table memory: single-port banks in two sub-banks, a lookup port that is never refused, a maintenance port with
  same-row read sharing and write forwarding, read-modify-write with the poison rule, SECDED per slot in every table,
  error injection, and a fixed 3,072-cycle init sweep.
- AXI4-Lite registers with 64-bit counters read through a snapshot, a hit-bit read window, AXI4-Stream command and
  receipt queues, irq, and the C register header `sw/kc_alpm_regs.h`.

The interface is specified in [doc/interface.rst](doc/interface.rst), the versioning protocol and its model check in
[doc/protocol.rst](doc/protocol.rst), the ALPM allocation policy in [doc/alpm_policy.rst](doc/alpm_policy.rst), the
verification in [doc/verification.rst](doc/verification.rst), the proofs in [doc/formal.rst](doc/formal.rst), the
synthesis set-up and figures in [doc/physical.rst](doc/physical.rst) and the design-review faults with their tests in
[doc/design_review.rst](doc/design_review.rst).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL by unit, file lists `kc_alpm.f` (synthesis) and `kc_alpm_chk.f` (bound checkers) |
| `dv/` | C++ reference model, Verilator harness and tests, unit testbenches, allocator and placement models, protocol models, formal harnesses, coverage, mutants |
| `doc/` | specification (reStructuredText) |
| `sw/` | C register header |
| `syn/` | synthesis, timing and elaboration set-up for Yosys and the OpenROAD flow |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible, SymbiYosys and, for `make model`, rumur.

```
make ci
```

This is the command that CI runs (`.ci/run`). It runs `make lint` beside the simulator builds, then `make test`
with `make elab` and `make formal` beside it at a lower priority, then `make mutants`, which runs every row of the
table of deliberate faults. Outside CI:

| target | runs |
| --- | --- |
| `make targets` | the runs of `dv/tests/cases/targets.list`: the LPM fills of the unit testbench and the top level, the full update-rate run, the EM and ACL fills of the unit testbench and the top level, `rehash_traffic` on both seeds, the aging soak under commands, and the second seeds of the directed top-level tests |
| `make coverage` | the cases of `make test` on simulators built with line, branch and cover-point counters, merged and reported against 90 % |
| `make mutants-pending` | the deliberate faults drawn but not yet run once (`dv/mutants/pending.tsv`) |
| `make model` | the Murphi protocol models (needs rumur) |
| `make synth`, `make synth-unit UNIT=name` | synthesis and timing of every child and the top, or of one module |
| `make pnr`, `make pnr-unit UNIT=name` | layout and sign-off of every child of `kc_alpm` on its own, or of one module, by the OpenROAD flow with `syn/config.mk` and `syn/kc_alpm.sdc`; the children past 40,000 cells, listed in `PNR_REDUCED` in `syn/pnr.mk`, are to be laid out at the reduced table sizes of the define `KC_LAYOUT_SIZES`, which is not built yet (see Known issues and `doc/physical.rst`) |
| `make alpm-policy`, `make acl-placement` | the ALPM allocator model and the ACL placement model |
| `make lpm-fill-top` | the IPv4 fill of the top level alone |

## Measured results

| figure | value | target | measured by |
| --- | --- | --- | --- |
| lookup latency | 22 cycles, constant | at most 24 | `make test` (every top-level test) |
| EM load factor at the first failed insert, top level under lookups in at least 75 % of cycles | 72-bit 99.73 %, 144-bit 98.55 %, even mix 95.69 % | at least 90 % | `make targets` (`em_fill_top_72`, `em_fill_top_144`, `em_fill_top_mix`), run before the merge of the aging-share, hit-bit and ALPM changes of this release |
| EM load factor at the first failed insert, unit testbench, batched, no lookups | 72-bit 99.7 %, 144-bit 98.4 %, even mix 95.9 % | at least 90 % | `make targets` (`em_fill_0` to `em_fill_2`), previous release |
| LPM fill before the first failure, allocator model | 93.3 % to 105.4 % of nominal over 16 route sets | at least 85 % | `make alpm-policy` (model only, not the RTL) |
| LPM fill before the first failure, RTL, IPv4 mix in one VRF | 135,896 routes, 103.7 % of nominal | at least 85 % | `make targets` (`lpm_fill_ipv4`), measured before two fixes of the previous release and not repeated |
| 10,000 route updates under 75 % lookup load | 905,862 cycles (6,002 inserts and 3,998 deletes, every one answered `OK`, lookups accepted in 75.0 % of cycles) | within 4,000,000 cycles | `make targets` (`lpm_update_rate_full`), previous release; CI runs 2,000 commands against the same rate |
| ACL rules held at the top level under lookups, 15 groups of 200 and one of 1,096 | 4,096, first refusal at rule 5,647 | 4,096 | `make targets` (`acl_fill_s1`), run on this release before the change to the evacuation of `SET_SPLIT`, which no ACL path uses |
| ACL rules held at the top level under lookups, halving group sizes | 4,096 with no refusal | 4,096 | `make targets` (`acl_fill_halving_s1`), run as the row above |
| ACL rules held before the first failure, allocator model | 4,096 or more in every group layout (worst 4,621) | 4,096 | `make acl-placement` (placement model) |
| setup slack at 2.5 ns, slow corner, and hold slack, fast corner, before placement | every one positive in the 20 children timed, least setup `kc_lpm_l1` +548.3 ps, least hold `kc_upd_ctrl` +6.1 ps; `kc_upd_lpm` not synthesized, `kc_tmem_acl` and the linked top not timed | at least 0 | `make synth` rules, unit by unit (`make synth-unit UNIT=name`), see `doc/physical.rst` |
| setup and hold slack after layout, slow and fast corners, routing and router DRC | `kc_hitmem`, `kc_resolve`, `kc_rst_sync` and `kc_upd_scan` laid out at full size and passed (least setup +977.4 ps in `kc_hitmem`, least hold +21.6 ps), no unrouted net, no DRC violation; the other 18 children not laid out | every unit passes | `make pnr-unit UNIT=name`, see `doc/physical.rst` |
| RAM macros at full size | 854 (368 `fakeram7_256x256`, 448 `fakeram7_64x256`, 6 `fakeram7_2048x39`, 17 `fakeregfile_128x64`, 15 `fakeregfile_64x64`) | every RAM over 4,096 bits | `make synth` (elaborated netlist), previous release |
| line and branch coverage of the RTL | not measured on this release; the previous release's partial run (unit testbenches and the first 5 top-level runs) gave 96.1 % of lines, 98.2 % of branches and 55 of 108 cover points hit | 90 %, every cover point | `make coverage` |
| CI time, 8 cores | 64 minutes (3,837 s) with the whole mutant table, empty HOME and cold compiler cache (see Known issues) | about 30 minutes | `.ci/run` on a clean clone |

## Known issues

Features and checks not finished for release 1.0:

- The audit's clearing of an uncorrectable L2 pivot or L3 route slot, with the recompute of every default copied
  from it, is specified in `doc/interface.rst` (Clearing LPM words) but not built. The audit reports such words and
  leaves them as stored, so `audit_repair` fails. One uncorrectable pivot also blocks every later command in its L1
  entry until it is rewritten, and every later `SET_SPLIT` that evacuates its family answers `UNCORRECTABLE`.
- Timing: 20 of the 22 children of `kc_alpm` are synthesized and timed before placement at full size, every one
  with positive setup and hold slack. `kc_upd_lpm` had not left Yosys after more than five hours of synthesis, still
  before mapping, when its run was stopped, so it has no netlist. The buffering of `kc_tmem_acl` (2,605,759 cells) before its timing was stopped twice by the machine
  running out of memory. The top and the linked timing need every child, so no path between children has been
  checked at 400 MHz, and `make synth` fails. The figures were measured before the layout section was added to
  `syn/config.mk`, which does not change synthesis, and were not measured again after it. The ALPM update engine's
  plan steps (64-pivot image, route packing, anchor search, entry split and merge packing) are one cycle each and
  may need pipelining once `kc_upd_lpm` is timed.
- Layout: `make pnr` lays out every child on its own and fails on this release. Four children (`kc_hitmem`,
  `kc_resolve`, `kc_rst_sync` and `kc_upd_scan`) were laid out at full size and pass the sign-off. The layouts of
  `kc_em_lkp`, `kc_host_regs` and `kc_lpm_lkp` (full size) had not finished. The 15 children past 40,000 cells are
  to be laid out at the reduced table sizes of the define `KC_LAYOUT_SIZES`, which no source reads yet, so
  `make pnr` refuses them. The recovery and removal of the synchronized reset are therefore checked only in the
  four finished layouts.
- Not run on this release: the gate-level check from unknown state, the LPM and EM fills and the full
  update-rate run of `make targets` (the figures above marked previous release or before the merge are older), the
  RTL fills of the IPv6, many-VRF, skewed, clustered and churn route sets (model only), and the update rate on a
  table filled to 80 % of nominal. The other runs of `make targets` were run once on this release, each on its own
  and not as one `make targets`: `acl_fill_s1`, `acl_fill_halving_s1`, `rehash_traffic_s1`, `rehash_traffic_s2`,
  `audit_live_counts_s2`, `audit_digest_s2`, `lpm_vrfs_s2` and `rehash_pause_s2` on the RTL before the change to the
  evacuation of `SET_SPLIT`, and the rest on the release RTL. Every one passed.
- Mutants: `make mutants` runs every row of `dv/mutants/mutants.tsv` in CI. M45 (the entry split's walk taking the
  pivots of a row the entry does not use) survives `unit_upd_lpm` and has neither a test nor a proof, so it is listed
  in `dv/mutants/known_survivors.tsv`. The fault can change the split's node only when an entry with fewer than four
  rows splits because every bank it does not use is down to the reserve, which needs over 150 L1 entries holding
  rows of one bank. No unit case builds that state, and the lookups stay correct, because the pivots that move are
  chosen again from the entry's own rows. A formal check of `kc_upd_lpm_esplit` that the walk counts exactly the
  pivots that are kept or moved would catch it and is not written. M08 plants no fault and is the one waived row.
  M48 and M49 survive `unit_upd_lpm` on their first runs and are listed too: each is believed equivalent (an
  array write past its end, which the front end drops, or a default length read only with its valid bit), but no
  proof holds yet (for M49 a miter of `kc_upd_lpm_l1def` alone holds, and that every reader of the L1 entries
  ignores the length is argued from the code, not proved). M11, M13, M18, M19, M38, M41, M50, M52, M56 and M60 are
  proved equivalent by the scripts in `dv/mutants/equiv`. M50's row took 1,475 s with its proof in the CI run
  below, against the runner's limit of 30 minutes, so the row is also listed as a known survivor in case the proof is
  cut off. The rows that left the table and the rows added for them (M60 and M61) are listed in
  `doc/verification.rst`.
- The formal proofs do not cover the L1 longest-pivot select or the ACL overflow winner tree, which are checked
  against a linear scan in simulation only. SECDED correction and detection follow from a proof that the encoder and
  decoder equal a reference Hamming code, not from a direct proof over every error pattern.
- `SET_SPLIT` inside an open transaction moves the split only over free rows.
- The aging scan drops a row whose turn ends while its read is in flight, but `kc_upd_ctrl` holds commands and
  rehash rows for the whole turn, so that drop is reached only in `dv/unit/upd_scan`, whose controller stand-in
  starts other work early.
- Coverage is not in CI and was not measured on this release: the harness build with coverage counters was stopped
  by the machine running out of memory three times. A coverage build also runs up to three times slower than the
  plain one (`unit_acl_lkp` 3.0 times, `unit_hitmem` 1.9 times), so `make test` keeps its own builds. The cover
  points that the full list of runs leaves unhit are not known yet, and each must get a test or a written reason
  before `make coverage` joins CI.
- CI time: one clean-clone `.ci/run` of this release (empty HOME, cold compiler cache) took 64 minutes (3,837 s)
  on 8 cores, against the aim of about 30. Lint, the simulator builds, `make test` (83 runs and the two listed known
  failures), elab and formal took about 20 minutes, and `make mutants` ran the whole table of 55 rows after them in
  about 44 minutes: 15 rows each build the top-level harness and 9 the `unit_upd_lpm` testbench, and the rows of
  M50 (1,475 s with its proof) and M13 (499 s) are the longest. The harness simulates about 400 cycles a second
  with its checkers, spread over about a hundred generated functions, so no one module dominates. A run on 2 cores,
  not tried, is estimated at four times as long, past the 120-minute limit.
- A rehash's placement cannot be predicted by the reference model, so from a `REHASH` until the next reset the
  top-level model checks the keys and results of every lookup but not where entries sit. Inside a transaction the
  model learns a chain's moved entries only from the receipt, so tests that run chains inside transactions can flag a
  lookup that finds a moved entry in its stash copy. Hit and age bits moved by cuckoo chains are checked exactly only
  in the unit testbench `dv/unit/hitmem`, and those of a compaction whose row write is held past the lookup latency
  in `dv/unit/upd_em` and `hit_port_hold` (both seeds pass on the merged RTL).
- The aging bound's terms for the longest command and for removals cannot be measured exactly at the ports, so the
  top-level aging tests check a looser bound than the specification's.
- Rule IDs are unique only among rules with the same match. Two ACL rules with different matches and one rule ID can
  both win a tie, and the answer then names either.
- `kc_upd_lpm.sv` (1,318 lines), `kc_upd_lpm_plan.sv` (680 lines) and `kc_upd_ctrl.sv` (634 lines) are longer than
  the house limit of about 600 lines.
- The protocol models leave out the rehash cursor and generation bit, all-or-nothing transactions, chains of more
  than one move, 144-bit entries and L2 copy-on-write (see `doc/protocol.rst`).
- The two host command queues (64 x 65 bits) are flop arrays, not macros.

Tests that fail and are listed in `dv/tests/cases/known_fail.list`:

- `audit_repair_s1`: the audit's clearing of uncorrectable L2 and L3 words is not built.
- `chain_bound_max_s1`: a new directed case for the cover point `c_chain_bound_max` (a chain placed after exactly 64
  moves). Its own set-up search for such a chain ends after no displacement, so it fails before it checks the
  block. Its twin `chain_no_victim_s1` (`c_rollback_no_victim`) passes.

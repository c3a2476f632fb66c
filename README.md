# Kallichore-ALPM

Kallichore-ALPM (`kc_alpm`) is an ingress lookup engine for a switch pipeline. For every parse vector it performs an
exact-match, a longest-prefix and an ACL lookup, one parse vector per cycle at 400 MHz, and returns one action record
after a fixed latency of 22 cycles. The tables live in SRAM with SECDED on every word, and a host changes them through
an ordered command stream in versioned transactions, so a lookup always sees the tables of exactly one committed
epoch.

This release has every lookup engine and every maintenance function of the first release in RTL and wired into the
top level: key builder, exact match, ALPM, ACL, the result merge, multi-command transactions, idle aging, `AUDIT` with
scrub, and hit bits for the EM and ACL tables. The ALPM update engine splits buckets and grows L1 entries up to 64
pivots, but does not yet split L1 entries, so the LPM fill target is missed by far (see
[Known issues](#known-issues)).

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
 | AXI4-Stream |<-----------|   drain, settle, abort), kc_upd_aged, kc_upd_em, kc_upd_rehash,|
 +-------------+  receipts  |   kc_upd_lpm, kc_upd_acl                                      |
                            +--------------------------------------------------------------+
                            | kc_upd_audit (digest, scrub) | kc_upd_scan (aging) -> kc_hitmem |
                            +--------------------------------------------------------------+
 +-------------+
 | kc_host_regs|  AXI4-Lite registers, profile window, 64-bit counters, error log and injection, irq,
 +-------------+  EM and ACL (kc_acl_hit) hit-bit windows
```

## Features in this release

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
  policy's trie node, an L1 entry taking up to four L2 rows (64 pivots), L1 entry splits when an entry cannot grow,
  VRF-spanning L1 entries with one root pivot per VRF, pivot and L1 defaults for covering routes (the L1 defaults by
  a sweep of the L1 flops), bucket and L1 entry merges and frees, and `SET_SPLIT` over free rows.
- ACL: 32 hashed banks of 64 rows assigned to up to 16 run-time groups by `ACL_GROUP`, a 256-entry flop ternary
  overflow array at fixed positions, lane winners and a 17-way priority merge (ties to the lower rule ID),
  `ACL_INSERT` and `ACL_DELETE` with k-choice placement by the least loaded row.
- Result merge: per-profile choice between the EM and LPM results, the ACL action (permit, deny, redirect, trap,
  copy to CPU, class) applied over it, and the source of the forwarding result in the record.
- Transactions: `BEGIN` (with all-or-nothing), any mix of EM, LPM and ACL commands, `COMMIT` and `ABORT`, a 256-row
  transaction log with `TXN_TOO_LARGE`, one-cycle commit, drain, row-based settle and abort, flop arrays settled in
  parallel.
- Idle aging: a scan over the EM hit and age bits at a set interval; an idle non-static entry is deleted in a
  transaction of its own and reported in an `AGED` receipt that carries its key. Hit and age bits follow entries
  moved by cuckoo chains, compaction and the rehash.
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
verification in [doc/verification.rst](doc/verification.rst) and the design-review faults with their tests in
[doc/design_review.rst](doc/design_review.rst).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL by unit, file lists `kc_alpm.f` (synthesis) and `kc_alpm_chk.f` (bound checkers) |
| `dv/` | C++ reference model, Verilator harness and tests, unit testbenches, allocator and placement models, protocol models, mutants |
| `doc/` | specification (reStructuredText) |
| `sw/` | C register header |
| `syn/` | synthesis and timing set-up for the OpenROAD flow (`make synth`) |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible, SymbiYosys and, for `make model`, rumur.

```
make lint test elab formal mutants
```

This is the command that CI runs. Outside CI, `make mutants-top` runs the deliberate faults that only top-level
tests catch, `make model` runs the Murphi protocol models (it needs rumur), `make coverage` measures line and branch
coverage, `make synth` and `make synth-units` synthesize and time the design and its units with the OpenROAD
flow, `make alpm-policy` runs the ALPM allocator model, `make acl-placement` the ACL placement model and
`make lpm-fill-top` the IPv4 fill of the top level.

## Measured results

| figure | value | target | measured by |
| --- | --- | --- | --- |
| lookup latency | 22 cycles, constant | at most 24 | `make test` (every top-level test) |
| EM load factor at the first insert failure, 72-bit keys | 99.7% | at least 90% | `make test` (`em_fill_0`) |
| EM load factor at the first insert failure, 144-bit keys | 98.4% | at least 90% | `make test` (`em_fill_1`) |
| EM load factor at the first insert failure, even mix | 95.9% | at least 90% | `make test` (`em_fill_2`) |
| LPM fill before the first failure, allocator model | 93.3% to 105.4% of nominal over 16 route sets | at least 85% | `make alpm-policy` (model only, not the RTL) |
| LPM fill before the first failure, RTL, IPv4 mix in one VRF | 135,896 routes, 103.7% of nominal, in a run of about an hour that `make test` stops at 30 minutes | at least 85% | `make test` (`lpm_fill_ipv4`, listed as a known failure because of its run time) |
| 10,000 route updates under 75% lookup load | 905,862 cycles (6,002 inserts and 3,998 deletes, every one answered `OK`, lookups accepted in 75.0% of cycles) | within 4,000,000 cycles | `make test` (`lpm_update_rate_s1`) |
| ACL rules held before the first failure, allocator model | 4,096 or more in every group layout (worst 4,621) | 4,096 | `make acl-placement` (placement model) |
| ACL rules held at the top level under lookups, 15 groups of 200 and one of 1,096 | 4,096, first refusal at rule 5,647 | 4,096 | `make test` (`acl_fill_s1`) |
| ACL rules held at the top level under lookups, halving group sizes | 4,096 with no refusal | 4,096 | `make test` (`acl_fill_halving_s1`) |
| lookup units, setup slack at 2.5 ns, slow corner, before placement | `kc_resolve` +1,760 ps, `kc_keybld` +1,215 ps, `kc_em_lkp` +1,499 ps, `kc_lpm_lkp` +845 ps, `kc_lpm_l1` +909 ps; the ACL units not timed | at least 0 | `make synth-units` |
| update engines, setup slack at 2.5 ns, slow corner, before placement | `kc_upd_scan` +1,433 ps; the other engines not timed | at least 0 | `make synth-unit UNIT=kc_upd_scan` |
| lookup-unit area before placement | `kc_resolve` 829 um2, `kc_keybld` 15,612 um2, `kc_em_lkp` 2,464 um2, `kc_lpm_lkp` 4,393 um2, `kc_lpm_l1` 98,182 um2, `kc_acl_lkp` 33,246 um2 | | `make synth-units` |
| RAM macros at full size | 854 (368 `fakeram7_256x256`, 448 `fakeram7_64x256`, 6 `fakeram7_2048x39`, 17 `fakeregfile_128x64`, 15 `fakeregfile_64x64`) | every RAM over 4,096 bits | `make synth` (elaborated netlist) |
| full-design cells, flops, area and slack | not obtained: a flat run ran out of memory, and the per-child run has not completed | slack of at least 0 at 2.5 ns | `make synth` |
| deliberate one-line faults caught | see `dv/mutants/mutants.tsv` and the known issues | every one caught or proved equivalent | `make mutants` (unit testbenches), `make mutants-top` (top-level tests) |

`make synth` synthesizes every child of `kc_alpm` as its own netlist, then the top with the children as black
boxes, and times the linked netlists at both corners. It has not completed on this release. `make synth-units`
synthesizes and times units one at a time, before placement and with an ideal clock.

## Known issues

Features not built yet, and what they leave missing:

- ALPM update engine: `SET_SPLIT` moves the split only across free rows and answers `TABLE_FULL` when a live bucket
  is in the way, because evacuation is not built (`lpm_set_split`). The plan steps of the engine (the 64-pivot
  image, route packing, the anchor search, and the entry split and merge packing) are one cycle each and have not
  been timed. A bucket merge into an anchor without a bucket is not made.
- The IPv4 fill figure was measured by the unit testbench's fill mode (`lpm_fill_ipv4`) before the engine was merged
  with two later fixes (the VRF-default log rule and the fill check of the testbench), and not repeated after them,
  because the run takes about an hour. Fills of the IPv6 and many-VRF route sets are measured in the allocation model
  only. The top-level fill (`make lpm-fill-top`) has not been run.
- The ALPM engine ignores the pending bit of an uncorrectable VRF default word when it decides whether the row is
  already in the transaction log (`ecc_lpm`). Whether an uncorrectable L2 or L3 word can make it skip a log row in
  the same way has not been examined or tested.
- L2 rows freed by a settle keep their old pivots, so `AUDIT` of the L2 table counts them as live (38 live pivots
  where 20 are reachable in `audit_digest`). The test checks only that the L2 result repeats between audits.
- An uncorrectable L3 route slot or L2 pivot is reported by `AUDIT` but not cleared, because the engine cannot yet
  recompute the defaults copied from the bucket (case R2-3 of `doc/design_review.rst`).
- The aging scan makes no step while a rehash runs its rows or while commands arrive back to back. With
  `AGING_INTERVAL` at 2, a step takes about 12 cycles, so one pass over the table takes about 100,000 cycles, and
  about 33 cycles once the ages of empty slots have reached the limit (measured in `aging_traffic`). The scan does
  not read the table, so it offers every slot whose age has reached the limit, and the controller reads the row of
  each to skip the empty ones. Age saturation at 3 is not tested at the top level.
- A compaction hands its hit-bit move over before its row write. If that write waits for its table port longer than
  22 cycles, a late hit of the moved entry can land in the new key's slot without being counted.
- The EM fill figures are measured in the update engine's unit testbench, with inserts batched and no lookup traffic,
  not at the top level. A rehash's placement cannot be predicted by the reference model, so from a `REHASH` until the
  next reset the top-level model checks the keys and results of every lookup but not where entries sit. Hit and age
  bits moved by cuckoo chains are checked exactly only in the unit testbench `dv/unit/hitmem`.
- Simulation speed: the top-level harness runs a few thousand cycles per second, and its C++ takes many minutes to
  compile.
- Synthesis: a flat synthesis of the whole design ran out of memory on a 24 GB machine (Yosys was killed at 8.2 GB,
  21.5 minutes into coarse synthesis). `make synth` now builds the 22 children one at a time (each run peaked at 1 to
  2.5 GB), but its run did not complete on a shared machine, so the design has no cell count, area or slack.
  `kc_acl_lkp` stayed in logic mapping for over an hour and was not timed, and `kc_acl_ovf` and every update engine
  except `kc_upd_scan` have no synthesis figures, so no ACL path and no update path other than the scan has been
  checked at 400 MHz. Unit figures put 0.5 ns of input and output delay on every port, so paths between children are
  checked only by the full run.
  The two host command queues (64 x 65 bits) are flop arrays, not macros. Not run on this release: `make pnr`,
  `make coverage` and the gate-level check from unknown state.
- The formal proofs cover the FIFO, a table-memory bank, the stash and the command queues only (`doc/formal.rst`).
- The harness does not check assertions in the first two clock edges after power-up, because a reset synchronizer that
  powers up low gives the flops behind it no reset edge in simulation. With some simulator seeds
  (`+verilator+seed+3` or `4`) the bound checkers report failures in that window, which the harness ignores, so a
  real failure there would be hidden too.
- The protocol models leave out the rehash cursor and generation bit, all-or-nothing transactions, chains of more
  than one move, 144-bit entries and L2 copy-on-write (see `doc/protocol.rst`).
- CI runs only the mutants that unit testbenches catch. The 12 that only top-level tests catch (M01 to M03, M08 to
  M11, M13, M20 to M22 and M31) each need a build of the top-level harness and run with `make mutants-top`, outside
  CI. They were last run in full on the previous release, where each was caught, waived (M08, M13) or a listed
  survivor (M11). M31 is new in this release and was caught in a run of the new rows. On this release the full run
  was started but had not finished when the release was cut.
- Mutants M11, M18, M19, M38 and M41 of `dv/mutants/mutants.tsv` survive their tests. Each is believed equivalent
  (an out-of-range loop iteration, or the reset value of a flop that is loaded before use) but not yet proved with
  eqy or covered by a new test. They are listed in `dv/mutants/known_survivors.tsv` and do not fail `make mutants`.
- Rule IDs are unique only among rules with the same match. Two ACL rules with different matches and one rule ID can
  both win a tie, and the answer then names either.
- The update controller (`kc_upd_ctrl.sv`, 840 lines), `kc_upd_lpm.sv` (1,123 lines), `kc_upd_lpm_plan.sv` (680 lines)
  and `kc_upd_rehash.sv` (691 lines) are longer than the house limit of about 600 lines.

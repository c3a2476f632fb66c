# Kallichore-ALPM

Kallichore-ALPM (`kc_alpm`) is an ingress lookup engine for a switch pipeline. For every parse vector it performs an
exact-match, a longest-prefix and an ACL lookup, one parse vector per cycle at 400 MHz, and returns one action record
after a fixed latency of 22 cycles. The tables live in SRAM with SECDED on every word, and a host changes them through
an ordered command stream in versioned transactions, so a lookup always sees the tables of exactly one committed
epoch.

This release has every lookup engine in RTL and wired into the top level: key builder, exact match, ALPM, ACL and the
result merge, with multi-command transactions. The ALPM update engine is a first version without bucket splits, the
aging scan is not yet connected to the command path, and the audit is not built (see [Known issues](#known-issues)).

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
 | AXI4-Stream |<-----------|   drain, settle, abort), kc_upd_em, kc_upd_rehash,            |
 +-------------+  receipts  |   kc_upd_lpm, kc_upd_acl                                      |
 +-------------+            +--------------------------------------------------------------+
 | kc_host_regs|  AXI4-Lite registers, profile window, 64-bit counters, error log and injection, irq
 +-------------+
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
  copy-on-write of L2 rows, in-place pending L3 slots, free-row and free-bucket bitmaps, and `SET_SPLIT` over free
  rows. One L1 entry per family, one pivot and one 16-route bucket per VRF (no splits yet).
- ACL: 32 hashed banks of 64 rows assigned to up to 16 run-time groups by `ACL_GROUP`, a 256-entry flop ternary
  overflow array at fixed positions, lane winners and a 17-way priority merge (ties to the lower rule ID),
  `ACL_INSERT` and `ACL_DELETE` with k-choice placement by the least loaded row.
- Result merge: per-profile choice between the EM and LPM results, the ACL action (permit, deny, redirect, trap,
  copy to CPU, class) applied over it, and the source of the forwarding result in the record.
- Transactions: `BEGIN` (with all-or-nothing), any mix of EM, LPM and ACL commands, `COMMIT` and `ABORT`, a 256-row
  transaction log with `TXN_TOO_LARGE`, one-cycle commit, drain, row-based settle and abort, flop arrays settled in
  parallel.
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

This is the command that CI runs. Outside CI, `make model` runs the Murphi protocol models (it needs rumur),
`make coverage` measures line and branch coverage, `make synth` synthesizes and times the design with the OpenROAD
flow, `make alpm-policy` runs the ALPM allocator model and `make acl-placement` the ACL placement model.

## Measured results

| figure | value | target | measured by |
| --- | --- | --- | --- |
| lookup latency | 22 cycles, constant | at most 24 | `make test` (every top-level test) |
| EM load factor at the first insert failure, 72-bit keys | 99.7% | at least 90% | `make test` (`em_fill_0`) |
| EM load factor at the first insert failure, 144-bit keys | 98.4% | at least 90% | `make test` (`em_fill_1`) |
| EM load factor at the first insert failure, even mix | 95.9% | at least 90% | `make test` (`em_fill_2`) |
| LPM fill before the first failure, allocator model | 93.3% to 105.4% of nominal over 16 route sets | at least 85% | `make alpm-policy` (model only, not the RTL) |
| LPM fill before the first failure, RTL | not measured (no bucket splits yet) | at least 85% | |
| 10,000 route updates under 75% lookup load | not measured | within 4,000,000 cycles | |
| ACL rules held before the first failure | 4,096 or more in every group layout (worst 4,621) | 4,096 | `make acl-placement` (placement model) |
| deliberate one-line faults caught | see `dv/mutants/mutants.tsv` and the known issues | 30 drawn, every one caught or proved equivalent | `make mutants` |

The synthesis figures of the previous release covered the exact-match design only and are no longer quoted. `make
synth` has not been run on this release.

## Known issues

Features not built yet, and what they leave missing:

- ALPM update engine: no bucket split, L1 entry split, pivot or L1 default maintenance, merge, or evacuation for
  `SET_SPLIT`. Each family has one L1 entry, each VRF one pivot with one bucket of 16 routes, and at most 64 VRFs per
  family hold routes. An insert past these limits is answered `TABLE_FULL`. The LPM fill and update-rate targets are
  therefore not measured on the RTL, and `SET_SPLIT` moves the split only across free rows. Tests
  `lpm_split_traffic`, `lpm_update_rate` and `lpm_set_split` are listed in `dv/tests/cases/known_fail.list`.
- Aging: the scan unit `kc_upd_scan`, its registers and unit testbench exist, but the command path does not take its
  aged entries, so the scan never steps and no `AGED` receipt is sent. Hit and age bits stay with the slot when a
  cuckoo move or a compaction moves an entry.
- `AUDIT` is not built and is answered `BAD_COMMAND`, so nothing clears an uncorrectable slot.
- ACL hit bits per slot are not kept.
- The EM fill figures are measured in the update engine's unit testbench, with inserts batched and no lookup traffic,
  not at the top level. A rehash's placement cannot be predicted by the reference model, so from a `REHASH` until the
  next reset the top-level model checks the keys and results of every lookup but not where entries sit.
- A rehash that pauses on a full row and resumes after a delete is tested in the update engine's unit testbench
  only, not at the top level.
- Simulation speed: the top-level harness runs about ten times slower than before the ALPM and ACL engines (the 32
  ACL banks dominate), and its C++ takes many minutes to compile.
- Not run on this release: `make synth`, `make pnr`, `make coverage` and the gate-level check from unknown state. None
  of the new units has been timed at 400 MHz.
- The formal proofs cover the FIFO, a table-memory bank, the stash and the command queues only (`doc/formal.rst`).
- The harness does not check assertions in the first two clock edges after power-up, because a reset synchronizer that
  powers up low gives the flops behind it no reset edge in simulation.
- The protocol models leave out the rehash cursor and generation bit, all-or-nothing transactions, chains of more
  than one move, 144-bit entries and L2 copy-on-write (see `doc/protocol.rst`).
- Mutants M11, M18 and M19 of `dv/mutants/mutants.tsv` survive their tests. Each is believed equivalent (an
  out-of-range loop iteration, or the reset value of a flop that is loaded before use) but not yet proved with eqy
  or covered by a new test. They are listed in `dv/mutants/known_survivors.tsv` and do not fail `make mutants`.
- Rule IDs are unique only among rules with the same match. Two ACL rules with different matches and one rule ID can
  both win a tie, and the answer then names either.
- Case R2-3 (audit and copied defaults) of `doc/design_review.rst` stays open until the audit and the ALPM defaults
  are connected.

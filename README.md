# Kallichore-ALPM

Kallichore-ALPM (`kc_alpm`) is an ingress lookup engine for a switch pipeline. For every parse vector it performs an
exact-match, a longest-prefix and an ACL lookup, one parse vector per cycle at 400 MHz, and returns one action record
after a fixed latency of 22 cycles. The tables live in SRAM with SECDED on every word, and a host changes them through
an ordered command stream in versioned transactions, so a lookup always sees the tables of exactly one committed
epoch.

This release brings up the block end to end on its final ports and pipeline: key builder, table memory, exact-match
lookup, resolver, single-command transactions and the host side. The ALPM and ACL engines are not built yet (see
[Known issues](#known-issues)).

## Block diagram

```
            pv_valid/pv_data/pv_profile/pv_tag                          res_valid/res_tag/res_record
                         |                                                          ^
                         v                                                          |
   +---------------------------------+   EM key   +----------------+  EM result  +------------+
   | kc_keybld                       |----------->| kc_em_lkp      |------------>| kc_resolve |
   |  input register, epoch stamp    |            |  hash, bucket  |             |  record,   |
   |  64 profiles (1R1W), byte select|  LPM key   |  read, compare |             |  s21 out   |
   |  kc_range_chk (16 checkers)     |--> (ALPM,  |  kc_em_stash   |             +------------+
   +---------------------------------+  not built)+----------------+                   |
                         | ACL key --> (ACL, not built)   |   ^ lookup port              v hit loc
                         |                                v   |                  +------------+
                         |                        +----------------+             | kc_hitmem  |
                         |                        | kc_tmem        |             | hit/age    |
                         |                        |  banks, SECDED,|             +------------+
                         |                        |  init sweep    |                   ^
                         |                        +----------------+                   | clear
                         |                                ^ maintenance port           |
   +---------------+  commands   +------------------------------------------------------+
   | kc_host_cmd   |------------>| kc_upd_ctrl, kc_upd_em: decode, epoch, pending writes, |
   | AXI4-Stream   |<------------| commit, drain, row settle, receipts                    |
   +---------------+  receipts   +--------------------------------------------------------+
   +---------------+
   | kc_host_regs  |  AXI4-Lite registers, profile window, counters, error log, injection, irq
   +---------------+
```

## Features in this release

- Parse vector in, action record out at a constant 22 cycles, no backpressure, `pv_ready` after reset.
- 64 run-time key profiles written through a register window in one cycle; EM keys of 72 or 144 bits, LPM keys of
  VRF plus IPv4 or IPv6/64, ACL keys of 160 or 320 bits carrying 16 port-range checker bits.
- Exact match: two ways of four banks, 1,024 rows of four slots each, four candidate buckets per key from a seeded
  CRC-32C hash with a nonlinear mixer, 144-bit entries in aligned slot pairs, a 64-entry stash compared in one cycle.
- Table memory: single-port banks split in two sub-banks, a lookup port that is never refused, a maintenance port
  that shares a same-row read and forwards a same-row write, read-modify-write with the poison rule, SECDED per slot,
  error injection, and a fixed 3,072-cycle init sweep.
- Versioning: pending entries with parity tags, commit in one cycle, drain, row-based settle, parallel stash settle,
  no epoch raise for a command that changed nothing.
- EM insert, modify and delete as single-command transactions, with receipts in order and malformed-command handling.
- EM inserts compact 72-bit entries inside a row to free a pair, and run a random-walk cuckoo chain of up to
  `CUCKOO_BOUND` moves, every moving entry protected by a stash copy, rolled back move by move at the bound.
- `REHASH` moves one way to a new seed in the background between commands, row by row behind a cursor, with a
  generation bit per slot, a drain before old copies are cleared, and a pause with a notice when a row does not fit.
- AXI4-Lite registers with 64-bit counters read through a snapshot, AXI4-Stream command and receipt queues, irq, and
  the C register header `sw/kc_alpm_regs.h`.

The interface is specified in [doc/interface.rst](doc/interface.rst), the versioning protocol and its model check in
[doc/protocol.rst](doc/protocol.rst), and the design-review faults with their tests in
[doc/design_review.rst](doc/design_review.rst).

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL by unit, file lists `kc_alpm.f` (synthesis) and `kc_alpm_chk.f` (bound checkers) |
| `dv/` | C++ reference model, Verilator harness and tests, unit testbenches, protocol models, mutants |
| `doc/` | specification (reStructuredText) |
| `sw/` | C register header |
| `syn/` | synthesis and timing set-up for the OpenROAD flow (`make synth`) |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and, for `make model`, rumur.

```
make lint test elab formal mutants
```

This is the command that CI runs. Outside CI, `make model` runs the Murphi protocol models (it needs rumur),
`make coverage` measures line and branch coverage, `make synth` synthesizes and times the full design with the
OpenROAD flow, and `make alpm-policy` runs the ALPM allocator model.

## Measured results

| figure | value | target | measured by |
| --- | --- | --- | --- |
| lookup latency | 22 cycles, constant | at most 24 | `make test` (every top-level test) |
| EM load factor at the first insert failure, 72-bit keys | 99.7% | at least 90% | `make test` (`em_fill_0`) |
| EM load factor at the first insert failure, 144-bit keys | 98.4% | at least 90% | `make test` (`em_fill_1`) |
| EM load factor at the first insert failure, even mix | 95.9% | at least 90% | `make test` (`em_fill_2`) |
| deliberate one-line faults caught | 17 of 22 drawn so far, 2 waived, 3 open | 30 drawn, every one caught or proved equivalent | `make mutants` |
| setup slack at 400 MHz, slow corner, after synthesis | +1,190 ps worst, no failing endpoint | no negative slack | `make synth` |
| hold slack, fast corner, after synthesis | +3.4 ps worst | no negative slack | `make synth` |
| cells and area after synthesis | 548,619 cells, 69 macros, 248,694 um2 | | `make synth` |
| line and branch coverage | 97.7% and 98.4% on an earlier snapshot | at least 90% | `make coverage` (not in CI) |

## Known issues

Features not built yet, and what they leave missing:

- ALPM engine: LPM lookups, updates, splits, VRF defaults and `SET_SPLIT`. The LPM fields of the record are zero and
  the LPM commands are answered `BAD_COMMAND`. The LPM fill and update-rate targets are not measured.
- ACL engine: lookups, groups, overflow array and updates. The ACL fields are zero and the ACL commands are answered
  `BAD_COMMAND`.
- Multi-command transactions (`BEGIN`, `COMMIT`, `ABORT`, all-or-nothing) are answered `BAD_COMMAND`; every command
  is its own transaction.
- The EM fill figures are measured in the update engine's unit testbench, with inserts batched and no lookup traffic,
  not at the top level. A rehash's placement cannot be predicted by the reference model, so from a `REHASH` until the
  next reset the top-level model checks the keys and results of every lookup but not where entries sit.
- No aging scan and no `AUDIT`. Nothing clears an uncorrectable slot, so a key whose buckets hold one can neither be
  inserted nor deleted until a reset.
- Hit and age bits are kept but not readable by the host, and they stay with the slot when a cuckoo move or a
  compaction moves an entry (a rehash copy clears them). Profile rows are write-only.
- A rehash that pauses on a full row and resumes after a delete is tested in the update engine's unit testbench
  only, not at the top level.
- Not run yet: `make pnr` and the gate-level check from unknown state. The synthesis figures have an ideal clock and
  no wire load, and at about 550,000 cells layout will have to run at reduced sizes or unit by unit. The synthesis
  raises the flow's memory limit to 9,216 bits so that the stash keys and the command queue stay flop arrays.
- The formal proofs cover the FIFO, a table-memory bank, the stash and the command queues only (`doc/formal.rst`).
  `make coverage` exists but is not part of CI yet, and one cover point of the update engine (`c_settle_wait_bank`)
  is never hit.
- The harness does not check assertions in the first two clock edges after power-up, because a reset synchronizer that
  powers up low gives the flops behind it no reset edge in simulation.
- The protocol models leave out the rehash cursor and generation bit, all-or-nothing transactions, chains of more
  than one move, 144-bit entries and L2 copy-on-write (see `doc/protocol.rst`).
- ALPM split policy (`make alpm-policy`, allocator model only): a single VRF of uniformly spread routes behind 1,000
  routes of another VRF reaches 85.0% of nominal (56 routes short of the 111,412 target), and 4,000 VRFs of skewed
  sizes reach 83.5%. The other sets reach 86.0 to 108.2%. The limit is the 512 L1 entries, and the target exits 1
  until the architecture changes.
- Mutants M11, M18 and M19 of `dv/mutants/mutants.tsv` survive their tests. Each is believed equivalent (an
  out-of-range loop iteration, or the reset value of a flop that is loaded before use) but not yet proved with eqy
  or covered by a new test. They are listed in `dv/mutants/known_survivors.tsv` and do not fail `make mutants`.
  The ALPM and ACL shares of the 30 mutants are not drawn yet.
- Cases R2-3 (audit and copied defaults) and R2-4 (unequal ACL groups) of `doc/design_review.rst` are open until the
  audit and ACL work. R2-1 is settled in the allocator model only.

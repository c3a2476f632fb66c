Protocol models
===============

The versioning protocol of the update engine, and the timing of lookup reads
against maintenance writes, are checked with two Murphi models before the
update engine RTL is trusted. The models are run with rumur, which translates
a model into a C verifier that explores every reachable state. A violated
invariant, assertion or liveness property, a deadlock, a cover that is never
reached and a read of an undefined field are all errors.

Transaction model
-----------------

``dv/protocol/kc_commit.m`` follows the protocol at the level of messages. A
host sends commands to the update engine and checks the receipts. The engine
reads and writes table rows through the maintenance port of table memory, one
request and one response at a time, and writes the stash flops directly.
Lookups enter at any time and are stamped with the committed epoch. Each lookup
reads its candidate rows and the stash at one point of its choice, which may
fall anywhere before the drain that follows its epoch ends.

The engine follows the versioning rules of the architecture. Transaction
writes are pending-add and pending-delete entries tagged with the parity of the
next epoch. Commit increments the epoch register, and a commit of a
transaction that changed nothing leaves it unchanged. After a commit the engine
waits until every lookup that was in flight at the commit has read, and then
settles every logged row with one read-modify-write and the stash in one
parallel step. Abort does the reverse without a drain.

A new copy of a key goes to a free slot of a candidate row or to the overflow
stash entry. When every candidate slot is taken, a cuckoo move makes room. The
move copies a valid entry of another key into the move entry of the stash,
writes it at a free slot of its other candidate row, overwrites its old slot
with the new pending-add and frees the stash copy after a drain, before the
next command starts.

.. list-table:: Size of the transaction model
   :header-rows: 1

   * - Parameter
     - Value
   * - Keys
     - 2 (key 0 hashes to row 0 only, key 1 to rows 0 and 1)
   * - Data values per key
     - 2
   * - Table
     - 2 rows of 2 slots
   * - Stash
     - 2 entries (one overflow entry, one move entry)
   * - Epoch register
     - modulo 4, with the parity rule of the design
   * - Lookups in flight
     - at most 2
   * - Commands per transaction
     - at most 2, plus BEGIN and COMMIT or ABORT
   * - Command and receipt queues
     - 1 entry each

.. list-table:: Checks of the transaction model
   :header-rows: 1

   * - Check
     - Form
   * - Every lookup answer equals the committed table of its stamped epoch.
     - assertion
   * - The table seen with the parity of the current epoch equals the
       committed table. Until the drain ends, the table seen with the previous
       parity equals the previous committed table.
     - invariant
   * - Between commands, the view of the open transaction equals its changes
       and no key has more than one visible copy.
     - invariant
   * - Pending tags carry the parity of the open transaction, or of the commit
       being settled, and nothing is pending outside a transaction.
     - invariant
   * - Every lookup in flight carries the current epoch, or the previous epoch
       until the drain ends.
     - invariant
   * - Receipts arrive in command order and carry a legal code and the epoch
       that the commits so far imply.
     - assertion
   * - A response, receipt or command that the receiving state does not
       expect.
     - error
   * - From every state the engine can return to idle with every receipt
       delivered.
     - liveness

Covers confirm that the run reaches the collisions the model exists for. They
include a lookup of the previous epoch reading after the commit, lookups
reading while a settle or abort write is in flight, a lookup of a moved key
reading while its old slot is being overwritten and while its stash copy waits
for the drain, a settle write with two pending slots in one row, cuckoo moves
inside and outside a transaction, a full table and an empty commit.

Pipe model
----------

``dv/protocol/kc_pipe.m`` steps the exact-match lookup pipe and the
maintenance path of two banks, one clock cycle per rule. The bucket read is at
stage 2 and the stash compare at stage 2 plus ``STASH_OFFSET``. The stages
before the read only carry the epoch stamp, so the distances of the design
(read in c8, compare in c9) are kept relative to each other. Bank 0 holds row A
and bank 1 holds row B. Each of these rows shares its sub-bank with one other
row, which only lookup traffic reads. In every cycle a lookup of U, V or K may
enter, traffic may read the other row of one bank or of both, and the engine
may take its next step or wait.

Table memory in the model has these rules and no others:

* A lookup read is never refused. It returns the row as written in the same
  cycle, so a write to the row being read is forwarded to the lookup.
* A maintenance request is granted when the lookup does not use the sub-bank
  or reads the same row. A read then shares the lookup read.
* A row write is a read phase at the grant and a write phase no earlier than
  ``MERGE_CYCLES`` later, which needs the port under the same rule.
* While a row write is in flight, the bank grants no new maintenance request
  (``RAW_HOLD``).
* A stash entry written in one cycle is seen by compares from the next cycle
  on.

The engine runs two programs in sequence. The first is the chain in which every
candidate bucket is full. Row A holds U and row B holds V. The new key K goes
to V's slot as a pending-add, V goes to U's slot, and U goes to the stash,
where it stays. The copies of U and V are written through the single stash
write port, each in any cycle up to the first cycle in which the row write
that replaces it can take the port. The two row writes are issued back to back
in either order. After both have landed and a drain has passed, the copy of V
is freed, and the transaction is committed, drained and settled. The second
program modifies V inside row A. It writes the pending-delete of the old V in
slot 0 and the pending-add of the new V in slot 1 with two read-modify-writes
issued back to back, commits, drains, reads the row and settles both pending
slots with one write.

.. list-table:: Constants of the pipe model
   :header-rows: 1

   * - Constant
     - Design value
     - Meaning
   * - ``STASH_OFFSET``
     - 1
     - stash compare cycle relative to the bucket read cycle
   * - ``RAW_HOLD``
     - true
     - read-after-write hold in the bank
   * - ``MERGE_CYCLES``
     - 3
     - cycles from a grant to the write phase or the read data

Every lookup answer is compared with the committed table of its stamped epoch.
The model also checks that at most two epochs are in the pipe, that no chain
write lands before the stash copy of the entry it replaces, that the table
holds the expected image when both programs are done, and that both programs
can always finish. A write completion or read data that the engine does not
wait for is an error. Covers confirm a bucket read of U after its slot went to
V, a bucket read of V after K took its slot and before V reached row A, and a
settle write of two pending slots of one row.

Rules of the design
-------------------

The models hold with the following rules. Those that the architecture leaves
open were decided here.

* The stash is compared in the cycle after the bucket read, so the stash
  state and the row state a lookup sees are those after the same clock edge.
* The stash copy of a moved entry is written no later than the cycle in which
  the row write that replaces the entry takes the port.
* The row writes of a chain may be issued back to back and may land in either
  order, as long as every stash copy meets the rule above.
* A bank grants no maintenance request while a row write to it is in flight.
* A transaction commits only after every one of its row writes has completed.
* A pending-add of the open transaction is rewritten in place when its key is
  modified again, and emptied when its key is deleted. Only an entry committed
  before the transaction becomes a pending-delete. A pending-delete is not
  changed again within its transaction, and a later insert of its key places a
  new pending-add elsewhere.
* A cuckoo move takes only a valid entry whose key differs from the key of the
  command.
* Move writes carry valid entries and are not entered in the transaction log.
* A move copy is freed after a drain that starts once the last row write of the
  move has landed. In a transaction of one command the commit drain serves for
  it. Inside a larger transaction the engine drains before it sends the
  receipt of the command.
* A transaction is changed, and its commit raises the epoch, when one of its
  commands wrote to a table, even if the net effect is nil. A transaction
  whose commands wrote to no table (exact repeats, ``ACL_GROUP``, a
  ``SET_SPLIT`` that moves the split at once) commits with the epoch
  unchanged.

Counterexamples
---------------

Each of the following was found with a modified copy of a model. ``run.sh``
repeats the first and the third on every run.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Sequence
     - Rule
   * - ``STASH_OFFSET`` = -1
     - The copy of U is written at the end of cycle t, in which a lookup of U
       compares the stash. In cycle t+1 the write of V lands in U's slot, and
       the lookup reads that row and gets the forwarded V. The lookup finds U
       in neither place and returns a miss.
     - The stash is compared in the cycle after the bucket read.
   * - ``STASH_OFFSET`` = 0
     - The copy of V is written in the cycle in which K lands in V's slot. A
       lookup of V that reads the row and compares the stash in that cycle
       sees K in the row and the stash before the copy, and returns a miss.
     - The same rule. It is what allows a copy to be written as late as the
       cycle in which the replacing write takes the port.
   * - ``RAW_HOLD`` = false
     - The pending-add of V to slot 1 is granted while the pending-delete of
       slot 0 is still merging, so it merges the old row. Its write lands last
       and restores slot 0 to the valid old V. After the commit, lookups see
       the old and the new V.
     - A bank grants no maintenance request while a row write is in flight.
   * - A pending-add modified or deleted by marking it pending-delete
     - BEGIN, insert of a new key, insert of the same key with new data. The
       first copy becomes a pending-delete tagged with the next parity, which
       lookups of the current epoch see, so the key appears before the commit.
     - A pending-add of the open transaction is rewritten in place or emptied.
   * - Drain end without waiting for lookups
     - An insert outside a transaction commits while a lookup of the key
       stamped with the old epoch is in flight. The settle turns the
       pending-add valid before that lookup reads, and the lookup finds a key
       that its epoch does not hold.
     - The drain ends only when every lookup stamped before the commit has
       read.
   * - Commit of an unchanged transaction raises the epoch
     - BEGIN, COMMIT. The receipt carries an epoch one higher than the
       commits imply.
     - A commit that changed nothing does not raise the epoch.
   * - Pending writes tagged with the current parity
     - An insert outside a transaction writes a pending-add that lookups of
       the current epoch see before the commit.
     - Writes of transaction E+1 carry the parity of E+1.
   * - Cuckoo move without the stash copy that overwrites the old slot first
     - The moved key is found nowhere between the two row writes.
     - A cuckoo move copies the entry into the stash before any of its row
       writes.

Limits of the models
--------------------

The transaction model leaves out the all-or-nothing flag, failure codes other
than not found and table full, chains of more than one move, wide entries and
aligned pairs, compaction, the rehash cursor and the generation bit,
background work, the LPM and ACL tables with L2 copy-on-write, hit and age
bits, ECC and the transaction log limit. Its host waits for each receipt before
it sends the next command. A lookup reads rows and stash at one point, which
is the behaviour the pipe model shows for the design offset.

The pipe model runs two fixed programs rather than free commands. It has one
way with two banks, one engine row and one other row per bank, lookups of
three keys, and no pending stash entries at settle. Engine reads other than
the settle read, ECC and the key builder are not modelled. The settle path
after a drain is longer than the pipe, so the model does not measure how short
a drain may be.

Running the models
------------------

``dv/protocol/run.sh`` translates both models with rumur, compiles the
verifiers with ``cc -O2 -mcx16`` and runs them, each with a limit of 300
seconds. It then builds the pipe model with ``STASH_OFFSET`` = -1 and with
``RAW_HOLD`` = false, and requires each to fail with a wrong lookup answer.
The script exits non-zero on any error, counterexample, missing counterexample
or timeout. Its build folder is the first argument, else ``$BUILD_DIR``, else
``build/protocol`` under the repository root. The whole script, compilation
included, takes about three minutes. The counts of the failing runs vary a
little from run to run because the verifiers search with several threads.

.. list-table:: Measured results (8 hardware threads)
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``kc_commit.m``
     - 5,723,016
     - 21,130,672
     - 130 s
     - no error
   * - ``kc_pipe.m``
     - 11,808
     - 144,704
     - 2 s
     - no error
   * - ``kc_pipe.m``, ``STASH_OFFSET`` = -1
     - about 1,000
     - under 10,000
     - under 1 s
     - counterexample as expected
   * - ``kc_pipe.m``, ``RAW_HOLD`` = false
     - about 10,600
     - about 130,000
     - under 1 s
     - counterexample as expected

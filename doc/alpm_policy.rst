ALPM allocation policy
======================

The ALPM update engine places every route in a three-level structure. The 512 L1 entries are held in flops. Each
L1 entry owns one to four L2 rows of 16 pivots, and every pivot except an entry's own root points to one 16-slot L3
bucket. The L2 table has four banks of 320 rows, and an entry owns at most one row in each bank, so it holds 16 to
64 pivots. The engine chooses split points, grows and shrinks entries and merges underfilled buckets and entries by
the rules below. Every decision is made from a bounded set of candidates with counters and compares. The C++
allocator model in ``dv/alpm/alpm_alloc.h`` implements these rules exactly and is the reference for the RTL.

Structure and placement
-----------------------

The LPM key is the 12-bit VRF followed by the address, 44 bits for IPv4 and 76 bits for IPv6/64. L1 keys and pivots
are prefixes of that key, and IPv4 and IPv6 never share an entry. A route of address length 0 goes to the VRF default
table and never occupies L3.

A route lives in the bucket of the longest pivot covering it, among the pivots of the longest L1 entry covering it.
An L1 entry whose key is at least 12 bits long keeps a root pivot equal to its key, which may have no bucket. Under a
shorter key, which spans several VRFs, a VRF gets a pivot of length 12 when one of its routes is covered by no pivot
of the entry. Every other pivot has a bucket holding at least one route. No pivot is shorter than 12 bits, so a
pivot lies inside one VRF, and no pivot lies at or below the key of a longer L1 entry.

The anchor of a pivot is the longest pivot of the same entry that is shorter than it and covers it. The parent of an
L1 entry is the longest shorter L1 entry covering its key. The engine keeps the parent index of each L1 entry, the
route count of each bucket and the free-row count of each L2 bank in its own state. Pivot counts and free slots come
from the rows of the entry, which every command reads.

Rows of an entry
----------------

The rows of an entry are named by one row pointer per bank (``row_valid`` and ``row`` in ``kc_lpm_l1_ver_t``). A
lookup reads the row of every valid bank and selects the longest matching pivot of up to 64. A pivot may sit in any
slot of any row of its entry, and its position carries no meaning.

L2 rows are copy-on-write, and so is an L3 bucket that routes leave or join in a split or merge. A route written
into a free slot or marked pending-delete uses the slot states instead. A row that a command changes is written to
a free row of the same bank, the next version of the entry points to the copy, and the old row is freed after
settle. A row first taken in the open transaction is rewritten in place. A row left without pivots is not copied,
and its bank is cleared in the next version instead. This is how an entry gives rows back.

A new row goes to the bank with the most free rows among the banks that the entry's new rows do not use yet. The free
count of a bank for this choice is its count at the start of the step less the rows the command has already planned
in that bank, and ties go to the lower bank. The same choice serves growth and packing, and it keeps the four banks
within a few rows of each other.

Packing writes a list of pivots into the fewest new rows that hold it. The banks are chosen one at a time as above,
the chosen banks are filled in ascending bank order with 16 pivots each in list order, and the last row holds the
rest. The pivots of one entry enter a list in ascending order of their old bank and slot. Every old row of the
entry is freed, after settle when it was committed and at once when the open transaction took it.

Inserts and merges leave at least 8 free rows in every bank (the reserve). Only the updates a delete must make to
its own entry may use the reserve.

Choosing a node
---------------

Every split point is chosen by the same heavy-path walk over a set of keys (the routes of a bucket, or the pivots of
an entry) from a start node. At each step the keys under the two children of the current node are counted, the walk
moves to the child holding more keys (the 0 child on a tie), and that child becomes a candidate with its count. The
walk stops when no key lies below the current node or at the full key length. The candidate with the lowest score
wins, and on equal scores the one found first, which is the shorter node. The walk takes one step per key bit, each
step being 17 or 64 prefix compares and a population count.

Insert
------

An insert takes the steps below. A step that creates room restarts the insert after it completes. The engine plans
the whole insert on its working copy and checks every row, bucket and L1 entry it needs before the first write, so
an insert that fails changes nothing and returns ``RC_TABLE_FULL``.

#. If no L1 entry of the route's family covers the route, an entry of that family with a key of length 0, no rows
   and no default is created.
#. If no pivot of the entry covers the route (a VRF new to a VRF-spanning entry), the VRF's length-12 pivot is added
   without a bucket and placed as a new pivot.
#. If the covering pivot has no bucket, a bucket is allocated.
#. If the bucket has a free slot, the route is written there.
#. Otherwise the bucket is split.

After step 4 or 5 the defaults of the entry are updated for the new route.

Bucket split
~~~~~~~~~~~~

The heavy-path walk runs over the 17 routes (the 16 of the bucket of pivot *P* and the new one) from *P*. A node
holding *c* routes is valid when *c* is between 1 and 16, and its score is \|2\ *c* - 17\|. The winning node *N*
becomes a new pivot whose bucket takes the routes under *N*, and *P* keeps the rest in a rewritten bucket. Because
the shorter node wins the tie, the new bucket receives 9 routes where the walk offers both 9 and 8.

Placing a new pivot
~~~~~~~~~~~~~~~~~~~

The new pivot of a bucket split goes to the lowest free slot of the row holding *P*. A length-12 pivot, or a split
pivot whose row is full, goes to the lowest free slot of the entry's row in the lowest bank that has one. When every
row of the entry is full, the entry grows by one row in a bank chosen as above, provided it holds fewer than four
rows and that bank keeps the reserve. Otherwise the entry is split and the insert restarts.

Entry split
~~~~~~~~~~~

The heavy-path walk runs over the *t* pivot keys of the entry from its L1 key, counting a pivot equal to a node as
under it. A node is a candidate only when it is shorter than 12 bits or equal to a pivot key. A candidate holding *c*
pivots is valid when *c* and *t* - *c* are both between 1 and 63, and its score is \|2\ *c* - *t*\|.

A new L1 entry is created with the winning node *N* as key and the old entry as parent. The pivots at or under *N*
move to it with their buckets, so no L3 row is written. Because *N* is a pivot or spans VRFs, the new entry needs no
new root pivot. The remaining pivots are packed into rows of the old entry and the moved pivots into rows of the new
entry, in that order of bank choice. L1 entries whose parent was the old entry and whose keys lie under *N* take the
new entry as their parent.

Delete
------

A delete takes these steps:

#. The engine finds the route and plans the updates of its own entry, namely the defaults that name the route and,
   when the bucket is left empty, the removal of its pivot. When a bank has fewer free rows than these updates need
   in it, the delete fails with ``RC_TXN_TOO_LARGE`` and changes nothing.
#. The route's slot is marked pending-delete and every default that named the route is replaced.
#. A bucket left empty is freed and its pivot removed. The entry's own root keeps its pivot and loses only the
   bucket. Otherwise a bucket merge is tried.
#. If the entry has a parent, a entry merge is tried.
#. An entry that holds no route is freed, and its child entries take its parent as their parent.

A bucket merge applies when the pivot has an anchor and the bucket and the anchor's bucket hold at most 16 routes
together. Both go into one rewritten bucket of the anchor and the pivot is removed. An anchor without a bucket (the
entry's own root) takes the bucket as it is, so no L3 row is written. The update engine does not make this
hand-over. It saves no bucket and frees only one pivot slot, and a run of the ``merge`` policy with
the hand-over removed gives the same route counts on every set, including 136,151 and 134,237 on the two churn
sets.

A entry merge applies when the parent's pivots and the entry's pivots number at most 48 together, not counting the
entry's root when it has no bucket. The parent's pivots followed by the entry's are packed into rows of the parent,
and the entry is freed. Its child entries take the parent as their parent.

A merge is skipped when it finds no free bucket or row, or would take a bank below the reserve, so a delete never
fails for a merge.

Defaults
--------

The L1 default of an entry is the longest route shorter than its key that covers the key, and an entry shorter than
12 bits has none. The default of a pivot is the longest route shorter than the pivot that covers it and is not
shorter than its entry's key, so an entry's own root and a length-12 pivot have none. The engine keeps them as
follows:

* An inserted route *R* becomes the default of every pivot of its entry and every L1 entry that is longer than *R*,
  is covered by *R* and has no default or a shorter one.
* When *R* is deleted, every pivot and L1 entry whose default is *R* takes the longest route of *R*'s bucket that
  covers *R* and is shorter than it, else the default of *R*'s pivot. An L1 entry that finds neither takes the L1
  default of *R*'s entry.
* The new pivot of a bucket split takes the longest of the 17 routes that covers it and is shorter than it, else the
  default of *P*.
* A new L1 entry from an entry split takes the default of the pivot at its key, else the old entry's L1 default, and
  none when its key is shorter than 12 bits. Moved pivots whose default is shorter than the new key lose it.
* In a entry merge, a moved pivot without a default takes the child entry's L1 default when that route is not shorter
  than the parent's key.

A top entry and a new length-12 pivot start without a default, and bucket merges and frees change no default.

Rows needed
-----------

A step needs the resources in the table below at the moment it runs, and the rows it replaces are freed after settle.
Rows already taken in the open transaction are rewritten in place and need nothing.

.. list-table::
   :header-rows: 1
   :widths: 34 12 14 12 28

   * - Step
     - L1 entries
     - L2 rows
     - Buckets
     - Freed after settle
   * - Write into a free slot
     - 0
     - 0
     - 0
     -
   * - Default updates of an insert or delete
     - 0
     - 0 to 4
     - 0
     - the copied rows
   * - New top entry
     - 1
     - 0
     - 0
     -
   * - New length-12 pivot
     - 0
     - 1
     - 0
     - 0 or 1 row
   * - First bucket of a root
     - 0
     - 1
     - 1
     - 1 row
   * - Bucket split
     - 0
     - 1 or 2
     - 2
     - the copied rows, 1 bucket
   * - Entry split
     - 1
     - 2 to 5
     - 0
     - every old row of the entry
   * - Delete that empties a bucket
     - 0
     - 0 or 1
     - 0
     - 1 row, 1 bucket
   * - Bucket merge
     - 0
     - 1 or 2
     - 0 or 1
     - the copied rows, 0 or 2 buckets
   * - Entry merge
     - 0
     - 1 to 3
     - 0
     - 1 entry, every old row of both entries

An insert needs at most 1 L1 entry, 6 rows with at most 2 in one bank, and 2 buckets (an entry split followed by
growth for the bucket split). The model measured at most 5 rows. The updates a delete makes to its own entry need at
most one row in each bank of that entry and no bucket, and its merges need up to 3 more rows and 1 bucket.

The reserve guarantees the rows of deletes. Inserts and merges never leave a bank with fewer than 8 free rows. The
updates a delete makes to its own entry copy rows within their own banks or drop them, so after settle they have
freed at least as many rows in every bank as they took. Every bank therefore holds 8 free rows whenever a
transaction opens, and a transaction with up to 8 deletes never fails one for lack of rows. Neither L3 nor L1 needs
a reserve, because those updates take no bucket and no L1 entry. In every measured set about 95 rows per bank (about
208 for IPv6) are still free when L3 fills, so the reserve costs no routes.

Measured fill
-------------

The allocator model runs every route set below from an empty table, inserting one route per transaction until the
first failure. Every 20,000 operations and at the end of each run it checks that every route sits in the bucket
where the placement rule puts it, that the root, shadowing and parent rules hold, that every pivot and L1 default
equals its definition, and that no row, bucket or entry is leaked. The figures are produced by ``make
alpm-policy``, which runs, from the repository root:

.. code-block:: sh

   mkdir -p build/alpm
   g++ -O2 -std=c++17 -Wall -Wextra -Werror dv/alpm/alloc_model.cpp -o build/alpm/alloc_model
   build/alpm/alloc_model

The program exits with a nonzero status when a set stays below 85% of nominal (111,412 IPv4 or 55,706 IPv6 routes)
or a check fails, and the run takes under a minute. ``--attempts`` also runs the reduced policies, ``--same-index``
names the rows of an entry by one index shared by its banks, ``--batch N`` commits every *N* inserts, ``--reserve N``
and ``--merge-limit N`` change the reserve and the entry merge limit, ``--detail`` prints histograms and the most
resources one command took, and ``--check-every N`` sets the check interval.

The route sets are generated in the program from fixed seeds. The IPv4 realistic mix is half /24, 40% /16 to /23,
2% /8 to /15 and 8% /25 to /32. The uniform set draws lengths 1 to 32 with equal weight. The clustered sets put 60% of
the routes under 32 random /16 blocks (IPv4) or 64 random /32 blocks (IPv6), mostly long prefixes, and the rest
follows the mix. IPv6 routes lie under 2000::/3 with lengths 16 to 64, 40% /48 and 30% /64. The sets with 1,024
VRFs spread routes evenly over random VRF numbers, and the skewed set gives the VRF of rank *k* among 4,000 a weight
proportional to 1/*k*. A set marked "behind 1000" first inserts 1,000 routes in another VRF. The IPv6 sets assume
every L3 row holds IPv6 buckets (6,144 buckets).

.. list-table::
   :header-rows: 1
   :widths: 40 16 14 30

   * - Route set
     - Routes at first failure
     - Nominal
     - Resource exhausted
   * - IPv4 mix, 1 VRF
     - 135,923
     - 103.7%
     - L3
   * - IPv4 mix, 1 VRF behind 1000
     - 136,142
     - 103.9%
     - L3
   * - IPv4 mix, 1,024 VRFs
     - 135,591
     - 103.4%
     - L3
   * - IPv4 mix, 4,000 VRFs skewed
     - 122,276
     - 93.3%
     - L3
   * - IPv4 uniform /1 to /32, 1 VRF
     - 136,195
     - 103.9%
     - L3
   * - IPv4 uniform, 1 VRF behind 1000
     - 136,443
     - 104.1%
     - L3
   * - IPv4 uniform /1 to /32, 1,024 VRFs
     - 136,570
     - 104.2%
     - L3
   * - IPv4 clustered, 1 VRF
     - 135,474
     - 103.4%
     - L3
   * - IPv4 clustered, 1 VRF behind 1000
     - 135,554
     - 103.4%
     - L3
   * - IPv4 clustered, 1,024 VRFs
     - 138,207
     - 105.4%
     - L3
   * - IPv6 mix, 1 VRF
     - 67,941
     - 103.7%
     - L3
   * - IPv6 mix, 1 VRF behind 1000
     - 67,989
     - 103.7%
     - L3
   * - IPv6 mix, 1,024 VRFs
     - 68,152
     - 104.0%
     - L3
   * - IPv6 clustered, 1 VRF
     - 67,961
     - 103.7%
     - L3
   * - IPv4 churn, VRF 1 emptied
     - 136,151
     - 103.9%
     - L3
   * - IPv4 churn, 1,024 VRFs mixed
     - 134,237
     - 102.4%
     - L3

Every set ends when an insert finds no free bucket. At that point about 900 of the 1,280 L2 rows (450 for IPv6) and
at most 307 of the 512 L1 entries are in use, so neither L1 nor L2 limits these sets. The skewed set stops lowest
because each of its 4,000 VRFs needs a bucket of its own and the smallest VRFs hold only a few routes, so its buckets
average 9.95 routes against about 11.1 in the other sets.

In the emptied churn run, VRF 1 is filled to 111,000 routes on 267 L1 entries and then deleted in random order down
to one route under each of those entries. Entry merges bring it down to 1 entry, and VRF 2 then takes 135,884
routes before the first failure. In the mixed churn run, 100,000 routes over 1,024 VRFs are held while 200,000 are
replaced one delete and one insert at a time, and the table is then filled. Committing every 64 inserts
(``--batch 64``) changes no figure of the fill runs by more than 0.1% of nominal.

Rules left out
--------------

``--attempts`` measures the policy with rules removed. Every fill set gives the same figure without merges, because
a fill never deletes, but each merge is needed by one churn set.

.. list-table::
   :header-rows: 1
   :widths: 36 32 32

   * - Policy
     - Churn, VRF 1 emptied
     - Churn, 1,024 VRFs mixed
   * - No merges (``grow``)
     - 74.5% (L1 exhausted)
     - 76.3% (L3 exhausted while churning)
   * - Entry merges only (``entry-merge``)
     - 102.1%
     - 76.3% (L3 exhausted while churning)
   * - Bucket and entry merges (``merge``)
     - 103.9%
     - 102.4%

Without entry merges, the 267 entries left with one route each stay in use and VRF 2 runs out of L1 entries. Without
bucket merges, the replaced routes leave thinly filled buckets that no insert refills, and L3 runs out while 100,000
routes are held.

Three rules of the former policy, which had fixed pairs of 32 pivots, are left out because every set clears the
target by more than 8 points without them:

* Shifting routes into a neighbouring bucket before a split. It raises the routes per bucket where L3 limits (the
  mix set in one VRF reached 106.9% with shifts and 32-pivot pairs, against 103.7% now), but it costs up to
  63 candidate pivots times 17 leading-zero counts per insert and moves defaults along with pivot keys.
* Creating a root at a node that is not a pivot when an entry splits. Without it no entry split writes L3 or splits
  an anchor's bucket, and the candidates are the entry's pivots and the nodes that span VRFs. L1 never limits a set.
* Repacking an entry into fewer rows when deletes leave its rows sparse. Rows never limit a set, so an entry gives a
  row back only when the row loses its last pivot.

Row naming
----------

The rows of an entry could instead share one row index across its banks, with a bank mask in the L1 entry. The
model runs that naming with ``--same-index``. Every set reaches the same figure within a few routes, because L3
limits both, but the shared index costs more on the way.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - IPv4 mix, 1 VRF, at first failure
     - One pointer per bank
     - One shared index
   * - New L2 rows per command
     - 0.20
     - 0.31
   * - Most rows taken by one insert (one bank)
     - 5 (2)
     - 7 (3)
   * - L1 entries in use
     - 304
     - 336
   * - L2 rows in use
     - 897
     - 911

A change to one row under a shared index moves every row of the entry to a new index, and an entry can grow only
into a bank whose row at its index is free, else it moves or splits. One pointer per bank copies only the rows that
change and grows into any bank with a free row.

ALPM allocation policy
======================

The ALPM update engine places every route in a three-level structure: 512 L1 entries in flops, one L2 pair of
32 pivot slots per L1 entry, and one 16-slot L3 bucket per L2 pivot. It chooses split points, moves pivots and
merges underfilled buckets and pairs by the rules below. Every decision is made from a bounded set of candidates
with counters and compares, and the C++ allocator model in ``dv/alpm/alpm_alloc.h`` implements the rules exactly.

Structure and placement
-----------------------

The LPM key is the 12-bit VRF followed by the address, 44 bits for IPv4 and 76 bits for IPv6/64. L1 and L2 pivots
are prefixes of that key, and IPv4 and IPv6 never share a pivot. A route of address length 0 goes to the VRF
default table and never occupies L3.

A route lives in the bucket of the longest L2 pivot covering it, in the pair of the longest L1 entry covering it.
An L1 entry whose key is at least 12 bits long keeps a root pivot equal to its key, which may have no bucket. Under a
shorter key, which spans several VRFs, a VRF gets a pivot of length 12 when one of its routes is covered by no pivot
of the pair. Every other pivot has a bucket holding at least one route, and an L2 pivot is never shorter than 12
bits, so it lies inside one VRF. A pivot never lies at or below the key of a longer L1 entry.

The anchor of a pivot is the longest pivot of the same pair that is shorter than it and covers it. The parent of an
L1 entry is the longest shorter L1 entry covering its key. The engine keeps the parent index and the pivot count in
each L1 entry and the route count of each bucket in its own state, so no table is searched to find them.

Choosing a node
---------------

Every split point is chosen by the same heavy-path walk over a set of keys (the routes of a bucket, or the pivots of
a pair) from a start node. At each step the keys under the two children of the current node are counted, the walk
moves to the child holding more keys (the 0 child on a tie), and that child becomes a candidate with its count. The
walk stops when no key lies below the current node or at the full key length. The candidate with the lowest score
wins, and on equal scores the one found first, which is the shorter node. The walk takes one step per key bit, each
step being 17 or 32 prefix compares and a population count. For a score that measures the distance from half, no
node off the heavy path scores better than the best node on it.

Insert
------

An insert takes these steps, and a step that has to create room restarts the insert after it completes:

#. If no L1 entry of the route's family covers it, an entry of that family with a key of length 0 is created.
#. If no pivot of the pair covers the route (a VRF new to a VRF-spanning pair), its length-12 pivot is added. A full
   pair is split first.
#. If the covering pivot has no bucket, a bucket is allocated.
#. If the bucket has a free slot, the route is written there.
#. Otherwise the bucket is shifted if a shift exists, else it is split. A split in a full pair is preceded by a pair
   split.

Shift
~~~~~

A shift moves one pivot so that routes of the full bucket land in a neighbouring bucket with room, and needs no new
pivot. The candidates are taken from the 17 routes of the bucket (pivot *P*) and the new route.

* Child move-up. For each pivot *Q* whose anchor is *P* and whose bucket holds *h* routes, every node *N* that is a
  prefix of *Q*, longer than *P* and shorter than *Q* is a candidate. If *m* of the 17 routes lie under *N*, the
  candidate is valid when *m* is at least 1 and *h* + *m* is at most 16, and its score is max(17 - *m*, *h* + *m*).
  Applying it changes the key of *Q* to *N* and moves the *m* routes into the bucket of *Q*.
* Own move-down. If *P* has an anchor *A* holding *h* routes (0 when *A* has no bucket), the heavy-path walk over the
  17 routes from *P* gives the candidates. A node *N* with *c* routes under it is valid when it is not a pivot of
  the pair, 17 - *c* is at least 1 and *h* + 17 - *c* is at most 16, and its score is max(*c*, *h* + 17 - *c*).
  Only the best node of the walk competes with the child candidates. Applying it changes the key of *P* to *N* and
  moves the routes outside *N* into the bucket of *A*.

The lowest score wins. Ties go to the shorter node, then the lower VRF, then the lower address, and a child move-up
is taken before an own move-down on the same node. The child candidates are found from the common-prefix length of
each of the 17 routes with *Q*, so the work is 17 leading-zero counts for each of at most 31 children.

Bucket split
~~~~~~~~~~~~

The heavy-path walk runs over the 17 routes from *P*. A node holding *c* routes is valid when *c* is between 1 and 16,
and its score is \|2\ *c* - 17\|. The winning node *N* becomes a new pivot whose bucket takes the routes under *N*,
and *P* keeps the rest. Because the shorter node wins the tie, the new bucket receives 9 routes where the walk
offers both 9 and 8.

Pair split
~~~~~~~~~~

A pair is split when it holds 32 pivots and a step needs one more. The heavy-path walk runs over the 32 pivot keys
from the L1 key, counting a pivot equal to a node as under it. For a node *N* holding *c* pivots, a root is needed
(*r* = 1) when *N* is at least 12 bits long and is not a pivot itself. The node is valid when *c* and 32 - *c* are at
least 1, *c* + *r* and 32 - *c* are at most 31, and its score is \|\ *c* + *r* - (32 - *c*)\|.

A new L1 entry is created with key *N*. The pivots at or under *N* move to its pair with their buckets, so no L3 row
is written for them. When a root is needed, pivot *N* is created and takes the routes of its anchor's bucket that lie
under *N*, in a new bucket when there are any. The anchor's bucket is rewritten without them, and an anchor left
without routes is removed unless it is the entry's own root. L1 entries whose parent was the split entry and whose
keys lie under *N* take the new entry as their parent. The pending bucket split or pivot insertion then proceeds in
whichever pair now covers the route.

Delete
------

A delete marks the route's slot pending-delete and then does at most one bucket merge and one pair merge:

* A bucket left empty is freed and its pivot removed, except the entry's own root, which keeps no bucket. A
  length-12 pivot of a VRF-spanning pair is removed like any other.
* Otherwise, if the bucket and its anchor's bucket hold at most 16 routes together, both go into one rewritten bucket
  of the anchor and the pivot is removed.
* If the entry has a parent and the two pairs hold at most 24 pivots together, every pivot moves into the parent's
  pair and the entry is freed. Pivots without a bucket are dropped in the move, except the parent's own root. The
  freed entry's child entries take its parent as their parent. An entry without a parent that holds no route is
  freed.

A merge that finds no free bucket or pair is skipped, so a delete never fails for lack of rows.

Defaults
--------

The L1 default of an entry is the longest route shorter than its key that covers the key, and an entry shorter than
12 bits has none. The default of an L2 pivot is the longest route shorter than the pivot that covers it and is not
shorter than its entry's key. The engine keeps them as follows:

* A new pivot from a bucket split or a shift takes the longest route of its anchor's bucket that covers it, else the
  anchor's default.
* A new L1 entry takes the default of the pivot at its key when there is one. Otherwise it takes the longest route
  of the anchor's bucket that covers its key, else the anchor's default, else the old entry's default. Moved pivots
  whose default is shorter than the new key lose it, and a new root has none.
* In a pair merge, a moved pivot without a default takes the child entry's default when that route is not shorter
  than the parent's key.
* An inserted route becomes the default of every longer pivot of its pair and every longer L1 entry that it covers
  and whose default is shorter. A delete restores those defaults from the route's own bucket and its pivot's
  default.

Rows needed
-----------

Pairs and L3 buckets are copy-on-write. A step needs the rows in the table below at the moment it runs, and the rows
it replaces are freed after settle. A row first taken in the open transaction is rewritten in place and needs no new
row. Any free row may be taken.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 14 24

   * - Step
     - L1 entries
     - Pairs
     - Buckets
     - Freed after settle
   * - Write into a free slot
     - 0
     - 0
     - 0
     -
   * - New top entry
     - 1
     - 1
     - 0
     -
   * - New length-12 pivot
     - 0
     - 1
     - 0
     - 1 pair
   * - First bucket of a root
     - 0
     - 1
     - 1
     - 1 pair
   * - Shift
     - 0
     - 1
     - 2
     - 1 pair, 2 buckets
   * - Bucket split
     - 0
     - 1
     - 2
     - 1 pair, 1 bucket
   * - Pair split
     - 1
     - 2
     - 0 to 2
     - 1 pair, up to 1 bucket
   * - Bucket merge
     - 0
     - 1
     - 1
     - 1 pair, 2 buckets
   * - Delete that empties a bucket
     - 0
     - 1
     - 0
     - 1 pair, 1 bucket
   * - Pair merge
     - 0
     - 1
     - 0
     - 1 entry, 2 pairs

An insert needs at most 1 L1 entry, 2 pairs and 4 buckets (a pair split with a new root followed by a bucket split).
At most 512 pairs are referenced, so at least 128 of the 640 rows are free when a transaction opens, and these
hold the copies the transaction makes of committed pairs.

Measured fill
-------------

The allocator model runs every route set below from an empty table, inserting one route per transaction until the
first failure. Every 20,000 operations and at the end of each run it checks that every route sits in the bucket
where the placement rule puts it, that the root, shadowing and parent rules hold, and that no row is leaked. The
figures are produced by ``make alpm-policy``, which runs, from the repository root:

.. code-block:: sh

   mkdir -p build/alpm
   g++ -O2 -std=c++17 -Wall -Wextra -Werror dv/alpm/alloc_model.cpp -o build/alpm/alloc_model
   build/alpm/alloc_model

The program exits with a nonzero status when a set stays below 85% of nominal or a check fails. ``--attempts``
runs the reduced policies as well, ``--batch N`` commits every *N* inserts, and ``--check-every N`` sets the check
interval.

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
     - 140,098
     - 106.9%
     - L3
   * - IPv4 mix, 1 VRF behind 1000
     - 111,356
     - 85.0% (below target)
     - L1
   * - IPv4 mix, 1,024 VRFs
     - 129,543
     - 98.8%
     - L1
   * - IPv4 mix, 4,000 VRFs skewed
     - 109,491
     - 83.5% (below target)
     - L1
   * - IPv4 uniform /1 to /32, 1 VRF
     - 140,964
     - 107.5%
     - L3
   * - IPv4 uniform, 1 VRF behind 1000
     - 112,695
     - 86.0%
     - L1
   * - IPv4 uniform /1 to /32, 1,024 VRFs
     - 130,503
     - 99.6%
     - L1
   * - IPv4 clustered, 1 VRF
     - 138,344
     - 105.5%
     - L1
   * - IPv4 clustered, 1 VRF behind 1000
     - 132,900
     - 101.4%
     - L1
   * - IPv4 clustered, 1,024 VRFs
     - 130,954
     - 99.9%
     - L1
   * - IPv6 mix, 1 VRF
     - 70,117
     - 107.0%
     - L3
   * - IPv6 mix, 1 VRF behind 1000
     - 70,258
     - 107.2%
     - L3
   * - IPv6 mix, 1,024 VRFs
     - 70,057
     - 106.9%
     - L3
   * - IPv6 clustered, 1 VRF
     - 70,926
     - 108.2%
     - L3
   * - IPv4 churn, VRF 1 emptied
     - 112,757
     - 86.0%
     - L1
   * - IPv4 churn, 1,024 VRFs mixed
     - 128,843
     - 98.3%
     - L1

In the emptied churn run, VRF 1 is filled to 111,000 routes on 507 L1 entries and then deleted in random order down
to one route under each of those entries. Merges on delete bring it down to 4 entries, and VRF 2 then takes 112,250
routes before the first failure. Without merges (``--policy any-node``) the same run fails after 364 routes of
VRF 2. In the mixed churn run, 100,000 routes over 1,024 VRFs are held while 200,000 are replaced one delete and one
insert at a time, and the table is then filled. Committing every 64 inserts changes no figure of the fill runs by
more than 0.2% of nominal.

Limit of a single uniform VRF
-----------------------------

When one VRF holds most routes and its addresses are uniformly random, every L1 entry of that VRF covers a block
whose size is a power of two, and the blocks fill at the same rate. The entries therefore split in waves, each wave
doubling their number. If the entries left for that VRF are fewer than the last wave needs, a few entries keep a
block twice the size of the others. The first failure comes when one of them holds a little over 400 routes, about
the most its 32 pivots can hold for such routes, and the table then holds close to 85% of nominal. A VRF that has
all 512 entries to itself completes the last wave and fills L3 first, but 1,000 routes in a second VRF take away
the entries that wave needs. The big VRFs of the skewed set meet the same limit. The clustered set does not split in
waves and keeps 101.4% behind the same 1,000 routes.

Physical design
===============

kc_alpm is synthesized at full size for the ASAP7 PDK with the synthesis step of the OpenROAD flow and timed at
400 MHz with OpenSTA. Every RAM sits behind one of two wrappers, ``kc_sram_sp`` (single port) and ``kc_sram_1r1w``
(one read and one write port), which place the array on the platform's fakeram7 and fakeregfile macros in synthesis
and hold a behavioural model for simulation, lint and ``make elab``.

Memory macros
-------------

The macro view is selected by the macro ``KC_ASAP7_MACROS``, which ``syn/config.mk`` passes to the flow's slang front
end. ``SYNTHESIS`` cannot serve, because ``read_slang`` defines it on every read, ``make elab`` included, and that read
has no macro views. Each wrapper holds a small table of macro shapes and picks, from its ``WIDTH`` and ``DEPTH``
parameters, the shape whose tiling has the smallest footprint, counting the 2 um placement halo on every side of each
macro. A reduced table size therefore picks its own tiling from the same RTL.

``kc_sram_sp`` tiles the array in rows and columns of fakeram7 macros. The low address bits go to every macro, the
high bits enable one row, and the read row is registered to select the output. The last column's spare bits are
written as zero and never read. ``kc_sram_1r1w`` does the same on fakeregfile macros and, where a word is at most half
the macro width, packs several words side by side in one macro row and writes one of them through the macro's bit
mask. Each macro row gets its own copy of that mask, gated by the row's write enable, so that the lane decode
does not drive the mask pins of every row. The write-first bypass for a read and a write of the same address stays
in the wrapper for both views.

.. list-table:: Mapping of the exact-match and key-profile arrays
   :header-rows: 1
   :widths: 26 18 22 18 8 8

   * - Array
     - Wrapper
     - Macro
     - Tiling
     - Per array
     - Total
   * - Table memory sub-bank, 512 x 444 (16 arrays)
     - ``kc_sram_sp``
     - ``fakeram7_256x256``
     - 2 rows, 2 columns
     - 4
     - 64
   * - Hit and age memory, 8192 x 12
     - ``kc_sram_1r1w``
     - ``fakeregfile_128x64``
     - 16 rows, 4 words a row
     - 16
     - 16
   * - Key profiles, 64 x 958
     - ``kc_sram_1r1w``
     - ``fakeregfile_64x64``
     - 1 row, 15 columns
     - 15
     - 15

The platform's Liberty files give timing only, so the function of the macros is an assumption of the wrappers. A
simulation model of a macro, as the gate-level check will need, must implement it:

* The read data is registered in the macro and changes only on a read (``ce_in`` high and ``we_in`` low, or
  ``ren_in`` high). It holds through writes and idle cycles, which keeps the wrappers' read data exactly as in their
  behavioural models.
* ``wmask_in`` is active high, one bit per data bit.
* A read of a fakeregfile row that is written in the same cycle returns the old contents of the bits that the write
  does not change. Words of the same row in other lanes are therefore read correctly, and the wrapper's bypass
  covers the word being written.

The platform's own Verilog models do not follow these rules, so they must not be used for the gate-level check.

Timing constraints
------------------

``syn/kc_alpm.sdc`` is shared by synthesis and layout. Times are in ps and loads in fF, the units of the ASAP7
standard cell libraries.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Constraint
     - Value
     - Reason
   * - Clock ``clk``
     - 2,500 ps
     - 400 MHz, ideal before clock tree synthesis.
   * - Input delay, max
     - 500 ps
     - A neighbouring block uses 20% of the cycle.
   * - Input delay, min
     - 100 ps
     - Fastest clock-to-output of the neighbour at the fast corner.
   * - Output delay, max
     - 500 ps
     - The receiving block uses 20% of the cycle.
   * - Output delay, min
     - 0 ps
     - Hold requirement of the receiving flop.
   * - Input drive, output load
     - ``BUFx2_ASAP7_75t_R``, 3.898 fF
     - The flow's own values for ABC.
   * - ``rst_n`` of ``kc_alpm`` and ``kc_rst_sync``
     - false path
     - Asynchronous to ``clk``, it enters only the reset synchronizer.
   * - ``rst_n`` of every other block
     - io budget
     - The synchronized reset, driven by ``kc_rst_sync`` in the parent.
   * - Asynchronous clear pins, before layout
     - false path
     - The synchronized reset is one unbuffered net until placement.

Every input and output port carries both delays, ``rst_n`` included. The clock period is never relaxed to meet
timing. A failing path is fixed in the RTL.

The two exceptions that hold only before layout are set when the environment variable ``KC_PRE_LAYOUT`` exists.
``syn/sta.tcl``, the timing of ``make synth`` and ``make synth-unit``, sets it, so the figures of the synthesized
netlists below contain no recovery or removal check. The layout flow does not set it. Every layout step therefore
times the asynchronous clear pins, and the timing of a finished layout, after the reset tree has been built,
carries the recovery of the synchronized reset among its setup checks and its removal among its hold checks, at
both corners. In a block laid out alone the synchronized reset arrives on ``rst_n`` with the io budget of the
other inputs. The release must meet both checks at 400 MHz, because ``pv_ready`` rises on the first edge after the
release and the first stage of the key builder must be out of reset by the next edge.

Synthesis and timing run
------------------------

The whole design does not fit in memory as one flat netlist, so ``make synth`` builds it in parts. Every child of
``kc_alpm`` is synthesized as its own netlist, the top is synthesized with its children as black boxes, and the
timing is checked on all netlists linked together, so paths that cross from one child to another are counted. Each
child is also timed on its own against the io budget of the sdc. A netlist is made again only when one of its
sources or ``syn/config.mk`` changes, and a timing report only when its netlist, ``syn/kc_alpm.sdc`` or
``syn/sta.tcl`` changes. ``FLOW_HOME`` must name the flow directory of OpenROAD-flow-scripts.

The syntheses and timing runs go in parallel. ``SYN_JOBS`` sets the number of jobs and by default allows one job
for every 3 GB of memory free at the start, up to the number of cores. Each synthesis is the flow's ``synth`` step
with ``syn/config.mk``: slang front end, ``SYNTH_ARGS = -noabc``, hierarchical mapping, the macros as
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, corner WC. The top is mapped flat, because it holds a single flop and the
flow's hierarchy pass cannot size a black box.

Hierarchical mapping buffers a net only inside the module that drives it, so a net that fans out into other modules
leaves synthesis unbuffered. In ``kc_tmem_lpm`` the write grant of an L3 bank drives 62 pins of its sub-bank
wrappers and macros (301 fF) from a single NAND2 and alone misses setup by 1.3 ns. The flow buffers such nets only
after global placement, so ``syn/repair.tcl`` buffers every child's netlist first with OpenROAD's
``repair_design -pre_placement`` (``buffered.v``), and that netlist is the one timed and linked. The cell counts
below are those of synthesis, before these buffers. Each netlist is then timed by ``syn/sta.tcl`` in OpenSTA twice, setup
at the slow corner (SS libraries) and hold at the fast corner (FF libraries). The macro Liberty files have a single
corner and are read in both. ``make synth`` fails where any netlist has a failing endpoint or a report lacks its
totals.

OpenSTA gives every input delay a search tag of its own, and the time to seed them grows with the square of their
number (38 s for 10,000 input bits and 122 s for 20,000 on one unit). The update engines and their multiplexer
exchange whole table rows with the memories, so several children have tens of thousands of input bits
(``kc_upd_audit_mux`` has 125,012), and a single run would take hours. ``syn/sta.tcl`` therefore times a netlist
with more than 8,192 input bits in passes. Each pass applies the whole sdc and then removes the input delays of
every input outside one slice of 8,192. An input without a delay starts no path in OpenSTA, so a path from an
input is timed in the one pass that holds its input, and a path from a register in every pass. The report gives
each endpoint its worst slack over the passes, and an endpoint counts as unconstrained only if it is unconstrained
in every pass. The other setup checks run once with every input delay in place.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Path
     - Contents
   * - ``$(BUILD)/synth_units/<module>``
     - Flow results, logs and reports of one child, ``sta_slow.rpt``, ``sta_fast.rpt`` and ``seconds`` (synthesis
       time)
   * - ``$(BUILD)/synth``
     - The same for the top, the timing of the linked netlists, and ``figures.txt``, one row of figures per netlist

``make synth-unit UNIT=<module>`` runs the same steps on one module, and ``make synth-units`` on the modules named in
``SYN_UNITS``. Either can take any module of the design.

Hierarchical mapping
~~~~~~~~~~~~~~~~~~~~

``SYNTH_HIERARCHICAL = 1`` keeps every module above the platform's keep size (``SYNTH_MINIMUM_KEEP_SIZE``, 1,000 gate
equivalents on ASAP7) as its own module, and ABC maps one module at a time. The flow's ABC script computes structural
choices six times (``&dch`` once, ``&synch2`` five times), and that step grows much faster than the netlist. Wide
equality compares are its worst case: the AND of hundreds of XNORs is zero for almost every random pattern, so
thousands of nodes look equivalent in simulation and must be told apart by the SAT solver. One ACL lane (eight
320-bit compares, 8,191 AIG nodes) spends 13 s in ``&dch`` and 4 s to 5 s in each ``&synch2`` of a 50 s map (wall-clock
time on a loaded machine). The flat ACL lookup holds 16 such lanes and 16 CRC trees and stayed in ABC for over an
hour.

The slang front end gives every instance its own module name, so the 16 lanes are still mapped 16 times, but each
map is small. A compare array written as one always block would stay one module, so the ACL overflow compare is
placed in 16 blocks of 16 entries (``kc_acl_ovf_cmp``), each mapped on its own.

Flop arrays
~~~~~~~~~~~

The flow refuses an inferred memory above ``SYNTH_MEMORY_MAX_BITS``. Every RAM above 4,096 bits is a wrapper macro,
and the flop arrays below are larger and stay in flops. The limit is set to 81,920 bits, the size of the largest.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Array
     - Size
     - Reason for flops
   * - ACL overflow values and masks
     - 256 x 320 each
     - Read whole in every lookup
   * - ALPM L1 pivot keys and pointers
     - 512 x 76, 512 x 57 (twice)
     - Read whole in every lookup
   * - ACL bank masks
     - 32 x 320
     - Read whole in every lookup
   * - Stash keys
     - 64 x 144
     - Compared all at once
   * - ACL overflow actions
     - 256 x 24
     - Read whole in every lookup
   * - ACL settle lane buffer
     - 4 x 1,520
     - Four-row staging buffer
   * - Host command and receipt queues
     - 64 x 65
     - One bit wider than the widest register file

Measured figures
----------------

The figures below are per netlist before placement, with an ideal clock and without wire load. Setup is checked
at the slow corner and hold at the fast corner. A slack is the worst over every endpoint of the netlist, the
input and output budget of ``syn/kc_alpm.sdc`` included, and no endpoint fails unless the table says so.

Every row was measured on the RTL of this release with ``syn/config.mk`` as it stands, hierarchical mapping
included, by ``make synth-unit UNIT=<module>``, the step that ``make synth`` runs for each child. ``kc_acl_lkp`` was
not run again, because none of its sources has changed since ``make synth-unit UNIT=kc_acl_lkp`` measured its row
with the same set-up. The ``kc_keybld`` netlist was mapped before the row write masks of ``kc_sram_1r1w`` were
added, which apply only to a RAM with several words in a macro row and leave its profile RAM as it was. Run times
are wall-clock on a shared machine with a load average of 8 to 36, both timing checks included.

.. list-table::
   :header-rows: 1
   :widths: 16 10 8 16 9 15 10 9

   * - Netlist
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Setup slack (ps)
     - Hold slack (ps)
     - Run time (s)
   * - ``kc_rst_sync``
     - 5
     - 2
     - 0
     - 1
     - +1,883.9
     - +34.3
     - 20
   * - ``kc_keybld``
     - 107,784
     - 6,134
     - 15 ``fakeregfile_64x64``
     - 15,455
     - +1,340.0
     - +35.5
     - 3,552
   * - ``kc_em_lkp``
     - 21,261
     - 1,737
     - 0
     - 2,534
     - +1,519.8
     - +30.8
     - 258
   * - ``kc_em_stash``
     - 60,777
     - 12,767
     - 0
     - 9,453
     - +1,530.5
     - +47.1
     - 400
   * - ``kc_hitmem``
     - 5,036
     - 492
     - 16 ``fakeregfile_128x64``
     - 5,012
     - +680.5
     - +35.6
     - 63
   * - ``kc_lpm_lkp``
     - 38,278
     - 2,047
     - 0
     - 4,530
     - +815.4
     - +30.8
     - 260
   * - ``kc_acl_hit``
     - 52,678
     - 9,749
     - 0
     - 7,937
     - +1,586.9
     - +36.7
     - 399
   * - ``kc_resolve``
     - 4,880
     - 1,471
     - 0
     - 829
     - +1,759.8
     - +47.7
     - 25
   * - ``kc_upd_scan``
     - 635
     - 116
     - 0
     - 92
     - +1,429.2
     - +35.2
     - 43
   * - ``kc_host_cmd``
     - 46,164
     - 8,359
     - 0
     - 6,380
     - +1,437.5
     - +50.9
     - 134
   * - ``kc_host_regs``
     - 25,352
     - 4,845
     - 0
     - 3,709
     - +1,191.9
     - +36.5
     - 117
   * - ``kc_acl_lkp``
     - 265,298
     - 18,089
     - 0
     - 35,332
     - +1,201.9
     - +30.8
     - 5,583

Every netlist in the table meets setup and hold. The worst setup path of every child starts or ends at a port, with
the 500 ps budget of the port counted. The least setup slack is in ``kc_hitmem``, from the exact-match result at
the input (``em_res_s13``) through the address logic and the write-first bypass compare of its RAM wrapper to
``u_sram/bypass_data`` (15 gates, arrival 1,800.1 ps). Next is ``kc_lpm_lkp``, from the L2 bucket row at the input
(``tmem_lpm_l2_lkp_row_s12``) through the pivot pick to ``lpm_pivot_cand_s13`` (25 gates, arrival 1,676.1 ps). The
worst hold path of every child passes at most one gate, apart from ``kc_hitmem``, where it runs from
``hit_wr_write`` through three gates to the write enable of a macro.

``make synth`` was started on this release and did not complete in the time available, and the remaining children
were then run one at a time by ``make synth-unit``. Ten children (``kc_tmem``, ``kc_upd_audit``,
``kc_upd_audit_mux``, ``kc_upd_lpm``, ``kc_upd_acl``, ``kc_lpm_l1``, ``kc_tmem_lpm``, ``kc_acl_ovf``,
``kc_tmem_acl`` and ``kc_upd_ctrl``) and the top have no figures with the current RTL and set-up, so the linked
design has no figures and the paths between children are unchecked. The complete run writes all rows to
``$(BUILD)/synth/figures.txt``.

Not run
-------

Placement, clock tree synthesis, routing and the layout sign-off have not been run, and ``make pnr`` does not exist
yet, so no figure here includes wire load, clock skew or hold fixing. The recovery and removal of the synchronized
reset, which only a layout run checks, are therefore not measured. The gate-level check of the netlist from unknown
initial state is not run either.

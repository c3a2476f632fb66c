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
wrappers and macros (301 fF) from a single NAND2, and paths through it missed setup by up to 1.3 ns. The flow buffers such nets only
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

The figures below are per child netlist before placement, after the buffering of ``syn/repair.tcl``, with an ideal
clock and without wire load. Setup is checked at the slow corner and hold at the fast corner. A slack is the worst
over every endpoint of the netlist, the input and output budget of ``syn/kc_alpm.sdc`` included, and no endpoint
fails in any row that has figures. Cells, flops, macros and area are those of synthesis, before the buffers. The
run time is that of synthesis alone, wall-clock on a machine shared with layouts and other syntheses.

Every row was measured by the rules of ``make synth`` (``make synth-unit`` for single units) on the RTL of this
release, with ``syn/config.mk`` as it stood before its layout section was added. That section does not change
synthesis, but ``make synth`` will make every netlist again on its next run, and the rows were not measured again
after that change.

.. list-table::
   :header-rows: 1
   :widths: 18 11 9 9 11 12 10 9

   * - Netlist
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Setup slack (ps)
     - Hold slack (ps)
     - Synthesis (s)
   * - ``kc_rst_sync``
     - 5
     - 2
     - 0
     - 1
     - +1,886.8
     - +33.1
     - 19
   * - ``kc_keybld``
     - 107,784
     - 6,134
     - 15
     - 15,455
     - +1,330.8
     - +25.3
     - 179
   * - ``kc_em_lkp``
     - 21,261
     - 1,737
     - 0
     - 2,534
     - +1,477.5
     - +33.1
     - 126
   * - ``kc_em_stash``
     - 60,777
     - 12,767
     - 0
     - 9,453
     - +1,447.8
     - +46.9
     - 106
   * - ``kc_tmem``
     - 208,588
     - 25,050
     - 64
     - 203,977
     - +1,164.3
     - +25.4
     - 370
   * - ``kc_hitmem``
     - 5,036
     - 492
     - 16
     - 5,012
     - +1,177.6
     - +35.9
     - 49
   * - ``kc_upd_audit``
     - 228,258
     - 3,001
     - 0
     - 20,209
     - +1,149.4
     - +35.0
     - 336
   * - ``kc_upd_audit_mux``
     - 139,132
     - 0
     - 0
     - 12,902
     - +635.2
     - +116.4
     - 355
   * - ``kc_upd_lpm -``
     - not finished
     -
     -
     -
     -
     -
     - over 18,000
   * - ``kc_upd_acl``
     - 1,224,881
     - 16,049
     - 0
     - 120,663
     - +833.0
     - +35.1
     - 8,846
   * - ``kc_lpm_lkp``
     - 38,278
     - 2,047
     - 0
     - 4,530
     - +658.7
     - +33.1
     - 258
   * - ``kc_lpm_l1``
     - 773,402
     - 123,014
     - 0
     - 106,989
     - +548.3
     - +47.2
     - 2,739
   * - ``kc_tmem_lpm``
     - 656,690
     - 73,191
     - 318
     - 962,687
     - +1,030.9
     - +24.9
     - 1,269
   * - ``kc_acl_lkp``
     - 265,298
     - 18,089
     - 0
     - 35,332
     - +1,114.1
     - +33.1
     - 1,002
   * - ``kc_acl_ovf``
     - 924,617
     - 189,579
     - 0
     - 139,058
     - +1,034.1
     - +47.0
     - 3,175
   * - ``kc_acl_hit``
     - 52,678
     - 9,749
     - 0
     - 7,937
     - +1,489.5
     - +36.7
     - 256
   * - ``kc_tmem_acl``
     - 2,605,759
     - 348,267
     - 448
     - 1,032,970
     - not timed
     - not timed
     - 7,269
   * - ``kc_resolve``
     - 4,880
     - 1,471
     - 0
     - 829
     - +1,723.8
     - +46.9
     - 23
   * - ``kc_upd_ctrl``
     - 171,639
     - 10,500
     - 4
     - 20,917
     - +624.8
     - +6.1
     - 524
   * - ``kc_upd_scan``
     - 635
     - 116
     - 0
     - 92
     - +1,426.7
     - +34.9
     - 22
   * - ``kc_host_cmd``
     - 46,164
     - 8,359
     - 0
     - 6,380
     - +1,449.5
     - +44.4
     - 78
   * - ``kc_host_regs``
     - 25,352
     - 4,845
     - 0
     - 3,709
     - +1,190.0
     - +36.7
     - 161

The least setup slack is in ``kc_lpm_l1`` (+548.3 ps), followed by ``kc_upd_ctrl`` (+624.8 ps) and
``kc_upd_audit_mux`` (+635.2 ps). The least hold slack is in ``kc_upd_ctrl`` (+6.1 ps). Before buffering,
``kc_tmem_lpm`` missed setup by 1,288.7 ps at 2,416 endpoints, every one behind the unbuffered write grant of an L3
bank, and met it with +1,030.9 ps after.

Three parts of ``make synth`` have not completed, so ``make synth`` fails on this release:

* ``kc_upd_lpm`` had not left Yosys after more than five hours, still in the optimization passes before mapping,
  when its run was stopped, so it has no netlist.
* ``kc_tmem_acl`` (2,605,759 cells, 348,267 flops, 448 macros) was synthesized, but its buffering in
  ``syn/repair.tcl`` was stopped twice by the machine running out of memory, at 7.3 GB and 11.3 GB beside other
  runs, so it is not timed.
* The top and the timing of the linked netlists need every child, so paths between children are not checked. The
  children other than ``kc_upd_lpm`` hold 7,561,114 cells together.

Layout
------

``make pnr`` lays out every child of ``kc_alpm`` on its own with the OpenROAD flow, from the RTL to the flow's
``finish`` step, and signs off each layout. ``make pnr-unit UNIT=<module>`` does the same for one module. Every unit
is laid out with ``syn/config.mk`` and ``syn/kc_alpm.sdc`` as they stand, and only the design name differs between
units. The children past 40,000 cells, listed in ``PNR_REDUCED`` in ``syn/pnr.mk``, are laid out at reduced table
sizes, which the define ``KC_LAYOUT_SIZES`` selects. ``make pnr`` adds that define to ``VERILOG_DEFINES`` for them and
refuses such a unit before the flow starts while none of its sources reads the define, because the unit would
otherwise be laid out at full size. ``KC_PRE_LAYOUT`` is removed from the environment of the flow, so every step from
the floorplan to the final report times the recovery and removal of the asynchronous clear pins.

``make pnr`` tries every unit, whether or not others fail, and then fails unless every unit was laid out and passed
its check. Units run side by side, ``PNR_JOBS`` at a time. By default that is as many as the available memory holds
at ``PNR_MEMORY_GB`` (10 GB) each, at most ``PNR_CORES`` (all cores), and the ``PNR_CORES`` threads are divided between
the units that run. A unit is laid out again only when one of its sources, ``syn/config.mk``,
``syn/pnr_floorplan.tcl`` or the sdc changes, and checked again when its layout or ``syn/pnr_check.tcl`` changes.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Path
     - Contents
   * - ``$(BUILD)/pnr/<module>``
     - Flow results, logs and reports of one unit, ``flow.log``, ``pnr_check.rpt``, ``figures.row`` and ``seconds``
       (run time of the flow)
   * - ``$(BUILD)/pnr/figures.txt``
     - One row of figures per unit, written and printed by ``make pnr``

Layout settings
~~~~~~~~~~~~~~~

The layout section of ``syn/config.mk`` holds the settings below, shared by every unit. The synthesis settings
above it are those of ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Setting
     - Value
     - Reason
   * - ``CORE_UTILIZATION``
     - 40 %
     - Leaves room for the buffers of timing repair and for routing on M2 to M7.
   * - ``PLACE_DENSITY``
     - 0.60
     - The platform's value.
   * - Minimum core (``KC_MIN_CORE_AREA``)
     - 400 um2
     - At 40 %, ``kc_rst_sync`` gets a core of 2 um2, in which detailed placement cannot fit its flops beside the
       tap cells.
   * - Pin layers (``IO_PLACER_H``, ``IO_PLACER_V``)
     - M4 and M6 at the sides, M5 and M7 at top and bottom
     - A unit laid out alone has every bus as ports, ``kc_em_lkp`` 3,975 of them. Two layers an edge give about 18
       pin positions per um at the placer's closest spacing of two tracks, where M4 and M5 alone give about 10.
   * - Core edge per port (``KC_PORT_PITCH``)
     - 0.08 um
     - Uses about 70 % of the pin positions, which leaves tracks for the wires that leave the pins.
   * - ``MACRO_PLACE_HALO``
     - 2 um
     - The RAM wrappers choose their tiling with the same halo.
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - The repair after global routing sees estimated wires and the sign-off sees extracted ones.
   * - Routing layers
     - M2 to M7, clock from M4
     - The platform's values.

The minimum core and the edge per port are applied by ``syn/pnr_floorplan.tcl``, which the flow runs before it
creates the floorplan (``PRE_FLOORPLAN_TCL``). Where the core at 40 % would be smaller than either floor, the script
lowers the utilization of that unit until the core reaches it. Units with a lowered utilization show it in the
figures below. A larger core is not free, because the detailed router keeps every routing window of a batch in
memory, so its memory grows with the core area. ``kc_host_regs`` (32,352 nets on a core of 9,249 um2) held 7.0 GB in
the first routing iteration.

The flow repairs timing after clock tree synthesis and again after global routing. Its hold repair takes the worst
hold slack of each endpoint over both corners, so the fast corner is repaired together with the slow one and needs
no setting of its own. The input ``rst_n`` carries the io budget in every unit but ``kc_rst_sync``, and the repair
buffers its net like any other input.

Sign-off
~~~~~~~~

``syn/pnr_check.tcl`` runs in OpenROAD on the flow's ``6_final.odb`` with the extracted ``6_final.spef``. It reads
both corners with the flow's own Liberty script and ``syn/kc_alpm.sdc`` without ``KC_PRE_LAYOUT``, with the clock
propagated, and writes ``pnr_check.rpt``. A layout passes only if all of the following hold:

* Every signal net with two or more pins has wires.
* The router's report ``5_route_drc.rpt`` exists and lists no violation, and the last count in the router's log is
  zero.
* The worst setup slack and the worst hold slack are at least zero at WC and at BC. Recovery is counted with setup
  and removal with hold.
* Every input but the clock has a min and a max input delay, and every output a min and a max output delay, as the
  constraints stand after they are read.
* There is exactly one clock and its period is 2,500 ps. The sdc that the flow itself wrote at the end has the same
  period and no false path to an endpoint.

Electrical limits (slew, capacitance, fanout) are reported and do not decide the result.

Measured layouts
~~~~~~~~~~~~~~~~

The rows below are the figures of ``make pnr-unit`` for each unit that has been laid out, from
``$(BUILD)/pnr/<module>/figures.row``. Every one is at full size and passed every check of the sign-off. Slacks are
in ps, the core area in um2 and the run time is that of the whole flow, wall-clock beside other runs.

.. list-table::
   :header-rows: 1
   :widths: 16 8 7 10 7 10 9 10 9 8 8

   * - Unit
     - Cells
     - Macros
     - Core (um2)
     - Util. (%)
     - Setup WC
     - Hold BC
     - Setup BC
     - Hold WC
     - DRC
     - Time (s)
   * - ``kc_hitmem``
     - 6,390
     - 16
     - 12,743
     - 41.2
     - +977.4
     - +21.6
     - +1,283.0
     - +44.7
     - 0
     - 3,433
   * - ``kc_resolve``
     - 5,550
     - 0
     - 2,062
     - 44.5
     - +1,701.1
     - +39.2
     - +1,854.8
     - +36.5
     - 0
     - 2,165
   * - ``kc_rst_sync``
     - 12
     - 0
     - 393
     - 1.5
     - +1,786.2
     - +34.1
     - +1,900.2
     - +75.3
     - 0
     - 221
   * - ``kc_upd_scan``
     - 943
     - 0
     - 393
     - 30.0
     - +1,364.2
     - +34.4
     - +1,440.0
     - +29.6
     - 0
     - 409

Every signal net of these units has wires and the router reports no violation.

The other units have no layout on this release. ``kc_em_lkp``, ``kc_host_regs`` and ``kc_lpm_lkp`` are under 40,000
cells and are laid out at full size, but their runs had not finished. The 15 units of ``PNR_REDUCED`` wait for the
reduced sizes, because no source reads ``KC_LAYOUT_SIZES`` yet, and ``make pnr-layout`` refuses them. ``make pnr``
therefore fails on this release.

Not run
-------

The reduced table sizes for layout are not built, so 15 children have no layout, and the gate-level check of the
netlist from unknown initial state is not run. No linked timing of the whole design exists, before or after layout.

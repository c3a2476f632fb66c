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
mask. Its write-first bypass for a read and a write of the same address stays in the wrapper for both views.

.. list-table:: Mapping of the full-size design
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
   * - ``rst_n``
     - false path
     - Asynchronous to ``clk``, it enters only the reset synchronizer.
   * - Asynchronous clear pins
     - false path
     - The synchronized reset is one unbuffered net before placement. Its recovery and removal checks belong to the
       layout run, after the reset tree is buffered.

Every input and output port carries both delays, ``rst_n`` included. The clock period is never relaxed to meet
timing. A failing path is fixed in the RTL.

Synthesis and timing run
------------------------

``make synth`` runs the flow's ``synth`` step with ``syn/config.mk`` (slang front end, ``SYNTH_ARGS = -noabc``, the
macros as ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, corner WC), then ``syn/sta.tcl`` in OpenSTA twice: setup at
the slow corner (SS libraries) and hold at the fast corner (FF libraries). The macro Liberty files have a single
corner and are read in both. ``FLOW_HOME`` must name the flow directory of OpenROAD-flow-scripts. Every output goes to
``$(BUILD)/synth``: the flow's results, logs and reports, and ``sta_slow.rpt`` and ``sta_fast.rpt``.

The flow refuses an inferred memory above ``SYNTH_MEMORY_MAX_BITS``. Two flop arrays exceed the default of 4,096 bits,
the stash keys (64 x 144 bits, compared all at once, so no macro can hold them) and the command queue (64 x 65 bits),
and the limit is set to 9,216 bits, the size of the larger.

Measured figures
----------------

The figures below were measured by ``make synth`` on the full-size design, setup at the slow corner and hold at the
fast corner, both with an ideal clock and without wire load.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Value
   * - Cells, macros included
     - 548,619
   * - Flops
     - 66,429 (60,487 without reset, 5,942 with asynchronous clear)
   * - Macros
     - 69: 64 ``fakeram7_256x256`` and 5 ``fakeregfile_64x64``
   * - Area
     - 248,694 um2
   * - Setup, slow corner
     - worst slack +1,190.1 ps (``s_axi_araddr`` to ``s_axi_arready``), no failing endpoint
   * - Hold, fast corner
     - worst slack +3.4 ps, no failing endpoint
   * - Run time
     - 1,771 s

Synthesis keeps only logic that reaches an output, so two macro groups of the mapping table are missing from these
figures. The hit and age memory (16 macros) is read only by the aging scan port, which nothing outside
``kc_hitmem`` uses yet, and ten of the fifteen key-profile columns hold only the LPM and ACL byte selects, whose
engines are not built. Both return, with their logic, when those units are connected.

The first run failed setup by 1,696.9 ps on 32 endpoints, every one a bit of the update engine's first hash stage.
The package function ``crc32c_key`` with the key length chosen at run time synthesized to a serial chain of about 80
gates. The update engine and the rehash now compute the CRC through ``kc_em_crc``, two constant XOR matrices of
balanced parity trees, as the lookup pipe does, and the figures above are from the run after that change.

Not run
-------

Placement, clock tree synthesis, routing and the layout sign-off (``make pnr``) have not been run, so no figure here
includes wire load, clock skew or hold fixing. The reset recovery and removal checks and the gate-level check of the
netlist from unknown initial state are also not run.

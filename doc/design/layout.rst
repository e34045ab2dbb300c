======
Layout
======

The whole core synthesizes to about 880,000 cells, far past the 40,000 cells that one layout may hold, so we lay it out one unit at a time. Each block is a unit's top module from ``asw_core`` with its RAM macros, synthesized on its own and taken to a routed design by the stock OpenROAD flow on ASAP7. Every block uses the same flow configuration (``syn/config.mk``, with the block name in ``BLOCK``) and the same constraints (``syn/asw.sdc``, which the synthesis of the whole tops reads too). ``make pnr`` runs it. The tools behind each step are listed in ``tools/README.rst``.

Blocks
======

Only units under 40,000 cells are laid out whole. None of the larger units has a parameter that shrinks it, so they are not laid out yet. A build at reduced sizes needs such a parameter in their RTL first (the number of contexts, for example).

==================  ===============  ================================================
Unit                Top module       Layout
==================  ===============  ================================================
stream output       asw_out_stream   whole block (ASW_MV only)
strip writer        asw_out_strip    whole block
vector scatter      asw_scat         whole block
pyramid builder     asw_pyr          whole block
command processor   asw_cmd          over the limit
AXI engine          asw_axi_engine   over the limit
scheduler           asw_sched        over the limit
tile cache          asw_tc           over the limit
warp pipeline       asw_warp         over the limit
gradient unit       asw_grad         over the limit
flow solver         asw_flow         over the limit
==================  ===============  ================================================

Constraints
===========

Every port gets a maximum and a minimum delay. Data ports take 40% of the 1,740 ps period on each side, because the neighbouring unit registers them, and 20 ps at least. The reset port takes 10% of the period, because it comes from a synchronizer register beside the block. A path from an input straight to an output is left 20% of the period, so a unit whose ready signal follows its input data cannot meet timing as a block.

Port delays count from the clock edge until the clock tree is built. From then on they count from the clock pin of one register of the block (``-reference_pin``), which the clock tree step picks and sources the SDC again with. The neighbouring units sit on the same clock tree, so the ports then see the insertion delay that the registers see, at each corner on its own. We tried a virtual port clock first. Without a latency, every input register missed hold by the insertion delay. With the latency that the router aligns to the tree, one latency has to span both corners, so ports took the soonest arrival of the fast corner and the latest of the slow one, and the strip writer lost up to 150 ps of setup and of hold that way.

The reset is a single net with thousands of loads and no buffers until placement repairs it, so it is untimed until the clock tree step, which removes the exception. After that it is timed like any input.

Hold and macros
===============

Hold is repaired with 10 ps in hand (``HOLD_SLACK_MARGIN``), to cover the change from estimated to routed wires. The stock clock tree step stops adding hold buffers at 20% of the cell count, which the first layouts reached with hold still failing, so a hook after it (``syn/cts_hold.tcl``) repairs hold again without the cap.

Every macro that the RAM wrapper can pick is listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, taken from ``rtl/common/macros/macros.f``, and the flow fails a block whose netlist holds any other. The fakeram and fakeregfile macros have no GDS of their own (``GDS_ALLOW_EMPTY``). The register-file macros carry all their pins on one edge on M4. With 2 um halos the macro placer packed the scatter unit's 85 macros 2.6 um apart, and the router could not reach the pins, so the halos are 5 um and the core is filled to 25%. This did not clear the violations, which still gather at the pin edges of the register-file macros in the scatter unit, the stream output and, at one macro, the pyramid builder.

======
Layout
======

We lay out the core one unit at a time. Each block is a unit's top module under ``asw_core``, whole and with its RAM macros, synthesized on its own at the slow corner and taken to a routed design by the stock OpenROAD flow on ASAP7. Every block uses the same flow configuration (``syn/config.mk``, with the block name in ``BLOCK``), the same hooks in ``syn/`` and the same constraints (``syn/asw.sdc``, which the synthesis of the whole tops reads too). ``make pnr`` runs every block from the RTL of the checkout and then fills the layout table of the README. The tools behind each step are listed in ``tools/README.rst``.

The ASW_FLOW top synthesizes to about 1,010,000 cells. The largest unit, the tile cache, is about 307,000 cells after synthesis and 549,394 after layout, and its synthesis, layout and equivalence check took 47 and 49 minutes and 8.8 GiB in two runs of ``make pnr`` on an 8-core machine with 24 GiB, beside the other blocks, so no unit has to be split. A unit would be laid out by its submodules only if one run of it could not finish on such a machine, and the README would then give the figure that showed it and a row for each submodule and for the unit's own top logic.

Blocks
======

Units run under their default parameters, which are those of the ASW_FLOW build. The stream output exists only in ASW_MV and is read from that build's file list. The scheduler and the command processor have logic that only ASW_MV uses (the stream grants in the scheduler's candidates, the decode of stream jobs and the refusal of pyramid and flow jobs), so each is laid out a second time with the parameters that ``asw_core`` gives it in ASW_MV.

==================  ===============  ==========================================================
Unit                Block            Notes
==================  ===============  ==========================================================
tile cache          asw_tc           the largest block, started first
warp pipeline       asw_warp
command processor   asw_cmd          holds the register block ``asw_regs``
command processor   asw_cmd_mv       ``asw_cmd`` with ``VARIANT`` 1, ``UNITS_PRESENT`` 5'b11100 (scatter, warp
(ASW_MV)                             and depth unit) and ``STREAM_PRESENT`` 1
gradient unit       asw_grad
scheduler           asw_sched        over 10,000 port bits
scheduler (ASW_MV)  asw_sched_mv     ``asw_sched`` with ``VARIANT`` 1
AXI engine          asw_axi_engine   over 11,000 port bits
flow solver         asw_flow         with its segment and write logic
pyramid builder     asw_pyr
vector scatter      asw_scat         85 register-file macros
depth unit          asw_dep
strip writer        asw_out_strip
stream output       asw_out_stream   ASW_MV only, 136 register-file macros
==================  ===============  ==========================================================

If the register block moves out of the command processor into ``asw_core``, ``make pnr`` adds ``asw_regs`` as a block of its own.

Blocks run side by side, largest first, each on ``PNR_CORES`` cores (four, or all the cores of a smaller machine). The number that run at once is the number of cores divided by ``PNR_CORES``, but no more than the memory divided by ``PNR_BLOCK_GIB`` (9 GiB, above the largest peak seen, which was the tile cache's layout at 8.8 GiB), so the same recipe runs two blocks at a time on 8 cores and 24 GiB, and one on 2 cores. Each step of a block records its minutes and the peak memory of its largest process, and the table gives both. The flow keeps a database of every stage, 16 GB for the tile cache alone, so once a block is proved only its logs, reports, netlists and final GDS are kept (``PNR_KEEP=1`` keeps everything).

Constraints
===========

Every port gets a maximum and a minimum delay. A block is laid out alone, so the maximum delay of a port stands for the unit on the far side. We give each port the share of the 1,739 ps period (575 MHz) that its own block may spend on it, and the delay is the rest of the period. An output's share covers the path from its register to the port and an input's share the path from the port to its register, so a path from a register of one unit to a register of the next meets the clock when the two shares and any logic of ``asw_core`` on the net add up to at most one period. Outputs leave their registers through little logic and inputs carry most of it, so outputs take 40% and inputs 60%. Every port has 20 ps as its minimum delay. The reset takes 10% of the period as its delay, because it comes from a synchronizer register beside the block.

A path from an input straight to an output of a block gets the input's and the output's shares less one period, which is nothing at the defaults. Each such path, and each net that passes through logic of ``asw_core``, is part of a chain whose ports take other shares, so that the chain still adds up to one period from register to register. The logic of ``asw_core`` (the ORs of busy flags, the gates of a give-up, the choice between the strip writer and the stream) takes a tenth of the period on each net that it sits on, and it is timed only in ``make synth``, which synthesizes each top whole. The chains are:

====================  ================================================================  ========================================================
Chain                 Shares                                                            Reason
====================  ================================================================  ========================================================
warp start            scheduler ``o_start`` 20%, the strip writer's redo flags 25%,     the warp unit's ready looks up the redo state of the
                      every unit's ``i_start`` 80% and the warp unit's redo inputs      offered context
                      75%,
                      warp ``o_start_ready`` 45% (a quarter of the period from input
                      to ready), scheduler and stream ``i_start_ready`` 55%, the strip
                      writer's ``i_run_start_valid`` 45% behind an AND
strip restart         warp ``o_give_up_valid`` 30%, strip writer ``i_give_up_valid``    the strip writer answers a give-up with its restart in
                      70%                                                               the same cycle
stop                  command processor ``o_stop`` 20%, ``i_stop`` 80% (the gradient    the flow unit passes the stop on to the gradient unit
                      unit's 60%)
gradient result       gradient ``o_result_valid`` 55%, flow ``i_grad_result_valid``     the gradient unit drops a result of a stopped context in
                      45%                                                               the same cycle
gradient idle         gradient ``o_idle`` 20%, flow ``i_grad_idle`` 80%                 the flow unit's busy flags include the gradient unit's
busy and drain flags  command processor ``i_unit_busy``, scheduler ``i_ctx_draining``   ORs in ``asw_core``
                      and ``i_unit_waiting`` 50%
give-up               scheduler ``o_give_up_ctx`` and the discard flags 30%, the strip  the give-up reaches the AXI engine through the units'
                      writer's ``o_redo_valid`` 20%, engine ``i_give_up`` 60%           discard gates
pixel port            warp ``i_pix_ready``, strip writer and stream ``i_pixel_valid``   ASW_MV picks the strip writer or the stream by the job's
                      50%                                                               target
completions           strip writer ``o_complete_valid`` 20%, stream                     the stream yields to a strip writer completion in the
                      ``i_other_complete`` 80%, scheduler ``i_complete_valid`` and      same cycle
                      ``i_complete`` 50%
job record            command processor ``o_job_info`` 37%, scheduler ``i_job_info``      the scheduler orders an arriving job by its deadline in
                      63%                                                               the cycle it arrives
memory requests       command processor ``o_rd_req`` and ``o_wr_req`` 45%, engine       the command processor picks the request among the
                      ``i_rd_req`` and ``i_wr_req`` 55%                                 contexts by round robin in the cycle it leaves
write beats           engine ``o_wr_beat_ready`` 55%, every unit's ``i_wr_beat_ready``  the engine's beat ready reads its write data queue
                      45%
stream watchdog       command processor ``o_stream_watchdog`` 20%, stream               the stream chapter sets ``IRQ_STATUS.STREAM_WATCHDOG``
                      ``i_watchdog`` and ``o_watchdog_event`` 80%, command processor    in the cycle after the stall count is reached
                      ``i_stream_watchdog_event`` 20%
stream grant          stream ``i_grant_channel`` and ``o_grant_ready`` 80%              the grant handshake answers its channel in the same
                                                                                        cycle, and the display controller drives and takes the
                                                                                        pair from registers
====================  ================================================================  ========================================================

``syn/asw.sdc`` holds the shares as a list of ports, each with a port that only its unit has (a marker), so one file serves every block and both tops, and a list of the nets that cross a boundary with other than the default shares. The file checks that the defaults and every listed net add up to at most one period and that the period is that of 575 MHz, and stops any tool that reads it otherwise. ``make lint`` runs these checks in CI by reading the file with its timing commands stubbed out (``syn/check_sdc.tcl``).

Port delays count from the clock edge until the clock tree is built. From then on they count from the clock pin of one register of the block (``-reference_pin``), which the clock tree step picks and sources the SDC again with. The neighbouring units sit on the same clock tree, so the ports then see the insertion delay that the registers see, at each corner on its own. We tried a virtual port clock first. Without a latency, every input register missed hold by the insertion delay. With the latency that the router aligns to the tree, one latency has to span both corners, so ports took the soonest arrival of the fast corner and the latest of the slow one, and the strip writer lost up to 150 ps of setup and of hold that way.

The reset is a single net with thousands of loads and no buffers until placement repairs it, so the layout leaves it untimed from the floorplan (``syn/reset_untimed.tcl``) until the clock tree step, which removes the exception again (``syn/clock_tree_timing.tcl``). Every reported figure times the reset like any input.

Hold, pins and macros
=====================

Hold is repaired with 40 ps in hand (``HOLD_SLACK_MARGIN``), to cover the change from estimated to routed wires. With 25 ps the scatter unit's read completion port, repaired to 25 ps on the global routes, ended 8.3 ps short at the fast corner after detailed routing, and with 40 ps it kept 7.6 ps. The stock clock tree step stops adding hold buffers at 20% of the cell count, which the first layouts reached with hold still failing, so a hook after it (``syn/cts_hold.tcl``) repairs hold again without the cap.

The scheduler and the AXI engine have more port bits than every second track along the edge of their die holds at 25% utilization, so pins may take every track (``PLACE_PINS_ARGS``).

Every macro that the RAM wrapper can pick is listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, taken from ``rtl/common/macros/macros.f``, and the flow fails a block whose netlist holds any other. The fakeram and fakeregfile macros have no GDS of their own (``GDS_ALLOW_EMPTY``). The register-file macros carry all their signal pins in one narrow M4 column beside their own power straps. With 2 um halos the macro placer packed the scatter unit's 85 macros 2.6 um apart, so the halos are 5 um and the core is filled to 25%. The tile cache's crossbar between its 16 banks of macros does not route at 25%, so its core is filled to 20%. At 20% with 5 um halos the placer still set its RAMs side by side, each pin column 5 um from the back of the next RAM, and the router ended with 61 violations, 50 of them shorts, in those gaps, so the tile cache's halos are 10 um. Vias dropped from M5 onto the pins still broke the spacing to the straps, so a hook (``syn/macro_pin_tracks.tcl``) moves each placed macro until its pin column lies midway between two M5 tracks and keeps a strip of M5 clear beside it.

The command processor has 21,052 port bits, and its pins fill 98% of the tracks along the die edge. In one layout of the ASW_MV block the macro placer put a staging macro into a corner, about 1 um from the edge, and the 350 pins behind it had only that gap to climb out through, so detailed routing ended with 341 violations there. For both command processor blocks a hook (``syn/macro_fence.tcl``) fences the macros 20 um inside the core before they are placed, which leaves every pin room to turn into the core. The tile cache's RAMs lined every edge of its die with its response pins placed behind them, so it takes the same fence.

Equivalence
===========

Each routed netlist is proved equal to the RTL of its unit from reset: the reset is held for four cycles, and from then on every output and every macro pin must agree. The macros are black boxes in both designs and are compared at their pins. The synthesis run writes its inner stages beside the netlist, and the check takes them as guidance.

An unknown value of the RTL gets no allowance: wherever the RTL gives x, the netlist must agree for every value that the x can take. A read past the end of an array is such an x, and one that reaches an output or a macro pin leaves the check without a relation between the registers of the two designs. We therefore keep every read of the RTL inside its array:

* The RAM wrapper selects its macro row with a registered row index. Where the number of macro rows is not a power of two (19 rows in the scatter unit, 68 in the stream output), that index can point past the last row before the first read or after a read out of range. The spare row slots repeat the last row, so only the select logic grows and no compare enters the address path.
* The gradient unit reads its three line-buffer slots by a completion tag from the bus, its three read steps by a 2-bit step counter and its seven window rows by a row counter that rests at row 5 while stage 1 keeps loading. Each of these goes through a view padded to every index value, the extra entries again repeating the last.

Before these changes the scatter unit and the stream output gave no verdict within 1,800 s, and the gradient unit none in runs of 1,530 s, 2,838 s and an hour. Afterwards ``make pnr`` with ``PNR_CORES=2`` proved the routed netlists of the scatter unit in 21 s, the stream output in 8 s and the gradient unit in 70 s, and those of the command processor, scheduler, AXI engine, flow solver, pyramid builder and strip writer in 13 to 110 s each.

The inner stages name the RAM macros without defining them. The check reads a stage only where every macro is defined, so its job lists the macros' Liberty along with that of the cells. The stages carry the record of the registers that synthesis merged or removed. Without them the tile cache left 74 compare points undecided after an hour, with 856 registers of the RTL unpaired. Its stages are large enough to be packed, so the macro definitions could not be appended to them as text, as they had been for the smaller blocks. With the Liberty the check proves the routed tile cache equal in about four minutes, and the pyramid builder, whose stages are not packed, as before.

Synthesis of the tops
=====================

``make synth`` synthesizes ``asw_flow_top`` and ``asw_mv_top`` whole at the slow corner and gives, for each, the slack that the estimate of the layout leaves against the 1,739 ps period. The ports count from a virtual clock of the same period, which the estimate gives no clock tree, so that they see the registers' clock as the reference pin gives them in the layout. Each top must keep at least a tenth of the period (174 ps), which placement and the clock tree take, and ``make synth`` fails a top that keeps less and a constraint file whose period is longer than that of 575 MHz. Synthesis relaxes every path that has time left until it reaches 88% of the period, so most paths end just inside that aim. The estimate moves by tens of picoseconds between nearly identical versions of the RTL, so a change anywhere can push a path that sits near the aim below the margin. A top counts by the worse of two runs.

Multiplies
----------

Every multiply whose wider operand has 16 bits or more takes its operands from registers and writes its product to registers, and nothing else sits in that stage. Such a stage can still end near the margin. The scheduler's quantum product (then a 16x8 and an 8x8 partial product) was the latest path of ``asw_mv_top`` at 156 ps, and a 16x16 product of the reciprocal came next at 170 ps. The scheduler therefore multiplies the base by bytes, and the reciprocal takes each of its 16x16 products as two 8x16 products that an added stage puts together, which raised ``asw_recip_pkg::LATENCY`` from 11 to 15. The vector cache's row-times-pitch product picked its pitch out of the parameter slots in the product stage, so the pitch is now registered beside the row a stage earlier. The multiplies of this kind are:

=========================  ===================================  ===========================  ===================================
Module                     Product                              Operand bits                 Product registers
=========================  ===================================  ===========================  ===================================
``asw_recip``              mantissa times seed                  8x16, two 8x16               ``ms_hi_s2_r``, ``ms_lo_s2_r``
``asw_recip``              seed times first error               16x8, two 16x8               ``se_hi_s5_r``, ``se_lo_s5_r``
``asw_recip``              mantissa times first estimate        two 8x16, 16x9, 8x16, 8x9    ``mr_*_s8_r``
``asw_recip``              first estimate times second error    two 8x16, 16x9, 9x16, 9x9    ``re_*_s12_r``
``asw_warp_project``       A·R and B·R, each lane               two 8x16, two 8x9, 8x17,     ``low_low_r1_r``, ``low_high_r1_r``,
                                                                8x10 (signed)                ``hl_r1_r``, ``hh_r1_r``
``asw_warp_filter``        vertical texel weights               18x4, 18x5                   ``product_f3_r``
``asw_warp_vec_tag``       vector field row times pitch         9x16, 9x8                    ``pitch_low_m1_r``, ``pitch_high_m1_r``
``asw_out_strip_address``  output row times pitch               two 12x16                    ``addr2_low_r``, ``addr2_high_r``
``asw_sched``              quantum base times weight (24x8)     three 8x8                    ``product_outer_r``, ``product_middle_r``
``asw_sched_late``         strip index times strip interval     two 16x16                    ``product_low_r``, ``product_high_r``
``asw_flow_mul``           up to 32x32 as four partial          16x16 each                   ``low_low_r``, ``low_high_r``,
                           products                                                          ``high_low_r``, ``high_high_r``
``asw_dep_convert``        A's mantissa times the reciprocal's  two 16x8                     ``partial_low_t2_r``,
                           mantissa                                                          ``partial_high_t2_r``
``asw_scat_parallax``      f·tx and f·ty, once a job            17x16 (signed)               ``focal_tx_r``, ``focal_ty_r``
``asw_scat_parallax``      centre offsets times tz, once a job  17x16 (signed)               ``column_start_r``, ``row_start_r``
``asw_scat_parallax``      numerator mantissas times the        16x16, two                   ``product_x_7_r``, ``product_y_7_r``
                           reciprocal's mantissa
=========================  ===================================  ===========================  ===================================

The depth unit and the scatter's parallax stage each have an ``asw_recip`` of their own, listed above under its module.

``asw_flow_mul`` is used nine times by the flow solver (det at 21x21 bits, the squares of Gxy and Gxx - Gyy at 22x22, the four update terms at 22x24 and A·R at 24x25 for each axis) and once by the flow geometry (field row offset, 32x9). Its operands are registers of the caller, and its cross terms and final sum take the two stages after the products.

The other multiplies have operands below 16 bits (the tile cache's tile row times pitch is 9x12, the vector interpolation 12x10, the scatter's phase products 12x6), take a constant factor, or are bit-serial (the homography's start values and the pyramid's first row base), so the rule does not bind them.

Results
-------

Two runs of ``make synth`` on the RTL of commit 8488982 (the second on e55dc77, which changes only the summary's checks) gave the same figures:

==============  ===========  ===========  =========  =========  ==========  ==============================================
Top             First run    Second run   Cells      Registers  Area (µm²)  Latest path
==============  ===========  ===========  =========  =========  ==========  ==============================================
asw_flow_top    225 ps       225 ps       1,009,391  189,722    307,808     warp filter, vertical texel weights into
                                                                            their product
asw_mv_top      218 ps       218 ps       826,273    144,704    290,299     warp reciprocal, first estimate times second
                                                                            error
==============  ===========  ===========  =========  =========  ==========  ==============================================

Both tops keep the 174 ps, and the latest path of each is a multiply stage of the table above. A run of unchanged RTL repeats exactly, so the spread between runs comes from changes of the RTL.

The scheduler's deficit charges each context with the difference between its byte count and the count it charged last, and the command processor adds each context's parallax reports into its two 32-bit counters. Built as one 32-bit carry chain, each of these was too long for the period, so they add through ``select_count_sum`` in ``asw_pkg``, which forms the upper half for both carries of the lower half and picks one when the carry is known. The difference takes the complement of the last count and a carry in of 1. Each context adds a registered copy of its own report, zero when the report is not its own, so that no adder waits for a context compare. The command processor's fetch keeps a registered ring-pending flag for each context, so that no compare of a ring's head and tail lies on the path to the read request. The flag takes the new tail in the cycle of a doorbell write, so the fetch sees a doorbell in the cycle that it would see it with the compare.

Implementation results
======================

Churu-XBAR is closed against one 480 MHz clock (2,083 ps) on ASAP7. This page gives the timing of each unit, the synthesis of both builds, the unit layouts and the gate-level checks, with the longer accounts behind the README's known issues. Each figure names the make target that measured it. Only the layout figures include routed wires and a clock tree.

Unit timing
-----------

``make timing`` synthesizes each unit alone with Yosys, places it globally and buffers it with OpenROAD, and times it with OpenSTA at the slow ASAP7 corner with an ideal clock. ``make timing-<row>`` runs one row. ``make timing-auction-stages`` times each auction stage at 32 ports in a wrapper (``syn/auction_iter_wrap.sv``) that gives every stage input its own flop, and ``AUCTION_STAGES=2`` (for example) runs the named stages alone. Rows marked ``CHX_KEEP_NAMES=1`` were run with that option, which keeps flop names readable in the path report.

.. list-table::
   :header-rows: 1
   :widths: 12 14 12 10 20 32

   * - Unit
     - Build
     - Worst slack
     - Cells
     - Target
     - Note
   * - link_rx
     - per port
     - +526.2 ps
     - 18,106
     - ``timing-link_rx``
     -
   * - link_tx
     - per port
     - +1,247.8 ps
     - 11,008
     - ``timing-link_tx``
     - transmit valid registered
   * - xbar
     - 8 ports
     - +1,162.5 ps
     - 27,479
     - ``timing-xbar8``
     - placed at 10% utilization so that its 8,364 pins fit
   * - xbar
     - 32 ports, one output
     - +1,087.6 ps
     - 13,095
     - ``timing-xbar_output32``
     - the 32:1 multiplexer, select registers and restamp of one output
   * - slot_ctl
     - 32 ports
     - +513.0 ps
     - 145,536
     - ``timing-slot_ctl32``
     - taken before the bank read addresses were named for the checker, which changes no logic
   * - commit
     - 8 ports
     - +925.7 ps
     - 10,600
     - ``timing-commit8``
     - two matchings in flight
   * - commit
     - 32 ports
     - -1,068.1 ps, missed
     - 152,091
     - ``timing-commit32``, ``CHX_KEEP_NAMES=1``
     - see `commit`_
   * - credit
     - 32 ports
     - +440.5 ps
     - 52,377
     - ``timing-credit32``
     - registers load on an event or the apply strobe, and the apply cycle compares against the staged limit
   * - csr
     - 32 ports
     - +458.2 ps
     - 95,593
     - ``timing-csr32``
     - counters and interrupts in their own modules, latency check with the three-cycle DOWN wait
   * - fence
     - 32 ports
     - +1,628.6 ps
     - 1,536
     - ``timing-fence32``
     -
   * - req_track
     - 8 ports
     - +472.4 ps
     - 40,035
     - ``timing-req_track8``, ``CHX_KEEP_NAMES=1``
     - records in flops
   * - req_track
     - 32 ports
     - +477.8 ps
     - 50,191
     - ``timing-req_track32``, ``CHX_KEEP_NAMES=1``
     - records in 32 register-file macros (64x64)
   * - weight
     - 8 ports
     - +661.6 ps
     - 29,220
     - ``timing-weight8``
     - taken before the row copies loaded on ``cfg_apply``
   * - weight
     - 32 ports
     - +448.7 ps
     - 445,972
     - ``timing-weight32``
     - worst path inside the Q* tree
   * - auction
     - 8 ports
     - +101.6 ps
     - 57,740
     - ``timing-auction8``
     - see `auction`_
   * - auction
     - 32 ports, stage 1
     - +40.9 ps
     - 372,245
     - ``timing-auction-stages``
     -
   * - auction
     - 32 ports, stage 2
     - +48.8 ps
     - 120,743
     - ``timing-auction-stages``
     - see `auction`_
   * - auction
     - 32 ports, stage 3
     - +188.1 ps
     - 58,270
     - ``timing-auction-stages``
     - see `auction`_
   * - auction
     - 32 ports, stage 4
     - +212.2 ps
     - 30,857
     - ``timing-auction-stages``
     -
   * - auction
     - 32 ports, whole unit
     - -2,740.9 ps
     - 707,254
     - ``timing-auction32``
     - missed

req_track
~~~~~~~~~

At 32 ports each port's 64 VOQ records (56 bits each) sit in one ASAP7 64x64 register file. The ASAP7 register-file wrapper (``syn/pnr/asap7/chx_rf_1r1w.sv``) puts every array of 64 words or more on the macros, so the 8-port build (16 words a port) keeps its records in flops. Each tracker event takes its group's VOQ limit and age threshold into its own issue-stage register, so the roughly 1 ns of wire from a group copy to a far port lies on a path with no logic after it. The worst path at 32 ports runs from the event kind through the count update, the estimate compare and the age-stamp select into the record write register. The macros are placed by global placement only, without macro legalization, so the 32-port figure is an estimate of the placed design.

commit
~~~~~~

Commit decides a matching in eight cycles with two matchings in flight, so every round-robin pick has a cycle of its own. The pointers are held as masks, and the grant encode has its own cycle after the second accept. Every first-grant request is registered in four forms, one for each choice of the second accept of the matching before on the request's output and on the output of its input's edge. That accept is taken to the edge inputs in the second-accept cycle, so both selects come from flops and the first pick has no reduction ahead of it.

At 8 ports commit meets with +925.7 ps (10,600 cells, ``timing-commit8``). At 32 ports it misses by 1,068.1 ps with 152,091 cells (``timing-commit32``, ``CHX_KEEP_NAMES=1``). The worst path runs from ``prior_offer_q`` through the second-accept pick, the reduction of each output's accept and its gather into the edge input into ``input_taken_q``, 20 gates and 41 wire buffers. The next endpoints are the four registered request forms of the form cycle (``request_ab_q`` -780.0 ps), ``first_accept_q`` (-433.6 ps) and ``accept_from_q`` (-420.1 ps). The four picks and the choice of form lie on a loop of one slot, because the second accept of one matching decides the requests of the next matching's first grant. The pair flags in two forms add about 70% to the cells.

The table gives the other forms of commit that were timed at 32 ports (``timing-commit32``, ``CHX_KEEP_NAMES=1``). The one-slot forms decide a matching within one slot, as release 1.0 did, and the last of them is release 1.0's commit. In those forms the edge check, both fill iterations and the grant encode lie on a loop of one slot from the credit read to the strobe, because the credit unit counts the grants at the end of the strobe cycle, so a pipeline cycle in the fill does not relax the edge cycle. The two forms of the flags and the second credit flag of the present design open that loop.

.. list-table::
   :header-rows: 1
   :widths: 40 12 10 38

   * - Form
     - Slack
     - Cells
     - Worst path
   * - Two matchings in flight, the form of each flag chosen in the first-grant cycle
     - -1,150.9 ps
     - 139,933
     - ``taken_second_q`` through the form multiplexer of the kept flag, the gather of each input's kept flag across its row and that flag's fanout to every output's pick into ``first_offer_q``, 20 gates and 55 wire buffers. The 400 worst endpoints are all ``first_offer_q``
   * - One slot, the matching's valid bit folded into the captured pair flags
     - -612.7 ps
     - 87,664
     - ``edge_onehot_q`` through 18 gates and 40 wire buffers into ``first_offer_q``. ``second_grant_q`` -239.9 ps, ``fill_request_q`` -147.0 ps
   * - One slot, the fence and credit masks moved out of the first pick per pair
     - -949.6 ps
     -
     - input-pin fanout turned into long internal nets
   * - One slot, the same masks moved out per output
     - -1,320.2 ps
     -
     - as above
   * - One slot, kept flag formed at each output from its edge's open classes and the output's credit, scheduled mask folded into the captured flags, estimate compared with the scoreboard count below the count width only, a copy of the edge select for every eight outputs and a copy of the scoreboard live flags for every input
     - -1,096.1 ps
     - 96,422
     - ``first_offer_q`` through the offer reduction and the second-iteration pick into ``second_grant_q``, 24 gates and 46 wire buffers (1.5 ns). ``first_offer_q`` -769.3 ps
   * - One slot, the same without the copies of the edge select, with the kept and offer reductions held in kept partial ORs of eight ports
     - -867.9 ps
     - 88,134
     - ``credit_available`` through the kept flag and the first-iteration pick into ``first_offer_q``, 15 gates and 50 wire buffers (1.9 ns). ``second_grant_q`` -391.5 ps
   * - One slot, registered-request pick with one set of pair flags read by the fill requests and the class picks
     - -1,034.2 ps
     - 83,754
     - ``match_output_q`` through the kept-flag multiplexer, the idle flag's fanout across the row and the first-iteration pick into ``first_offer_q``, 19 gates and 45 wire buffers (1.7 ns). ``second_grant_q`` -524.9 ps
   * - One slot, the same with a second copy of the open flags that only the fill requests read
     - -962.7 ps
     - 86,630
     - ``first_offer_q`` through the offer reduction, which synthesis shares with the first accept's group flags, and the second-iteration pick into ``second_grant_q``, 25 gates and 30 wire buffers (1.1 ns). ``first_offer_q`` -849.0 ps
   * - One slot, registered-request pick with the pointers held as port numbers and one boost flag per pair (release 1.0)
     - -554.8 ps
     - 82,756
     - ``accept_pointer_q`` through the pointer decode, the second-iteration accept pick and the grant encode into ``issued_grant_q``, 17 gates and 34 wire buffers (1.3 ns). ``first_offer_q`` -551.3 ps, ``second_grant_q`` -405.7 ps, ``edge_open_by_output_q`` -199.5 ps

About two thirds of the worst path of every form is wire buffers, in chains of up to 20 between the group flags, the prefix and the outputs of one output's pick. Global placement puts the group flags next to the rows that feed them, so the path crosses the pair array two or three times inside one pick. Each pick reads one request bit from every row and drives one offer to every row, so any form of the edge cycle crosses the pair array at least twice inside the pick. Placement alone moves a path by several hundred ps: ``first_offer_q`` has the same logic in the first and last registered-request forms and gives -1,034.2 and -551.3 ps. A result at 16 ports does not predict the one at 32 ports. The kept-flag form met at 16 ports with +580.5 ps against +408.9 ps for the folded form (``syn/unit_timing.sh`` with ``-G NPORTS=16``, no make target).

auction
~~~~~~~

Stage 2 (``chx_auction_reduce``) forms the increment v - u. Each row compares the groups' best keys pair by pair and decodes the winner, which loses no compare, and the runner-up, which loses exactly one. The runner-up is decoded from its own compares rather than from the winner's flags, because those flags drive every select of the row and their wire would lie ahead of the runner-up select. Two candidates for the second value u are then selected at once: the winner's own second key and the runner-up's best key (min(v, 0) for a lone candidate). Each is subtracted from the winner's value v by a 19-bit Kogge-Stone prefix, and one compare of the two candidate keys finds the larger in parallel. Stage 2 registers both candidates with their increments and the compare's result, and stage 3 takes the chosen candidate right after its flops. A row thereby has two subtractors and one compare in place of the 56 compares of each group's second key with every other group's best key. Stage 3 ranks two bidders that chose the same output by an unsigned compare of their increments with the priority bit below, so each bidder sends 20 operand bits to its 31 compares where the folded compare took 39.

The levels of each prefix are kept nets (``keep``), and so are the carry terms of each group of five bits in the stage 3 compares. Without them synthesis maps each subtraction and compare as a carry chain, because it sees none of the wire delay around them. Stage 1 ranks with ``chx_auction_rank``.

The table below gives the forms that were timed, all before the stage flags were reset. The stand-in is 8 rows of 8 groups (``syn/unit_timing.sh chx_auction_iter_wrap`` with ``-G NPORTS=8 -G GROUP_LEVELS=0 -G STAGE=2``), and the 16-port stage 3 uses ``-G NPORTS=16 -G STAGE=3``. Neither has a make target. The 32-port figures are from ``timing-auction-stages``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Form
     - Stage 2 stand-in
     - Stage 3, 16 ports
     - 32 ports
   * - Increments formed in stage 2 by 72 subtractors a row
     - -318.2 ps
     - +675.2 ps (19,647 cells)
     - stage 2 -607.5 ps, stage 3 +202.8 ps
   * - No increment, folded compare in stage 3, folded compares in stage 2
     - +122.5 ps (66,776 cells)
     - +271.6 ps (33,077 cells)
     - stage 3 -388.7 ps (107,799 cells)
   * - As above, two-operand compares in stage 2
     - +442.5 ps (39,164 cells)
     - as above
     - stage 1 +70.7 ps, stage 2 +246.9 ps (157,423 cells), stage 3 as above
   * - One prefix-tree subtraction per bidder in stage 3, then a two-operand compare
     - as above
     - +307.2 ps (21,775 cells)
     - stage 3 -455.8 ps (56,775 cells)
   * - One subtractor a row after the second-value select, second-key compares kept, prefix left to synthesis
     - -339.4 ps (41,128 cells)
     - +667.1 ps (18,881 cells)
     - not run
   * - As above, prefix levels kept
     - -11.4 ps (44,406 cells)
     - as above
     - not run
   * - Two candidates subtracted, one compare of the candidate keys, candidate chosen in stage 2
     - -124.4 ps (30,444 cells)
     - as above
     - not run
   * - As above, candidate chosen in stage 3
     - -73.3 ps (30,493 cells)
     - +514.2 ps (22,384 cells)
     - not run
   * - As above, runner-up decoded from its own compares
     - +191.0 ps (30,303 cells)
     - as above
     - stage 2 +40.2 ps (121,629 cells), stage 3 -98.3 ps (56,047 cells)
   * - As above, stage 3 compares cut into groups of five bits with kept carry terms (the present form)
     - as above
     - +627.8 ps (22,906 cells)
     - stage 2 +94.8 ps (121,337 cells), stage 3 +26.0 ps (58,283 cells)

In the one-subtractor forms the subtraction lies after the runner-up select and adds about 430 ps to the stage 2 path, and the second-key compares put about 0.4 ns of wire between the compares and the selects. With the candidate chosen in stage 2, the compare of the candidate keys drives 38 select loads through a chain of 10 buffers (0.4 ns). With the runner-up taken from the winner's flags, the path crosses the winner decode, about 0.3 ns of wire, the runner-up decode and another 0.2 ns of wire before the select. The same logic with the prefix written as a loop in one procedure gave +231.0 ps on the stand-in, so placement alone moves that figure by about 40 ps.

The stage flags take the active-low asynchronous reset: the bidder flags of stages 2 and 3, the stage 3 candidate select and assignment copy, the stage 4 winner, bid, saturation, keep and weight-select flags and scheduled mask, and the context, converged and assigned flags of the held matching. Their data registers are not reset, because a flag qualifies each of them. ASAP7 has one reset flop (DFFASRHQNx1), in a single drive strength. Its setup time is 34.5 ps at the stage 3 endpoint below, where the plain flops at the other endpoints show 14 to 26 ps.

At 32 ports every stage meets (``timing-auction-stages``). Stage 1 gives +40.9 ps, on a path from a partial minimum of the side tree through its last levels into the renormalization price register. Stage 2 gives +48.8 ps, on a path from a group's key flop through the group compare, the candidate select and the prefix into an increment register, with 0.64 ns of wire buffers. Stage 3 gives +188.1 ps, on a path from a take-own select flop through the candidate select and the pair compare into a weight-select flag, which is a reset flop. Stage 4 has no stage flop of its own in the wrapper and gives +212.2 ps. The paths of stages 1 and 2 touch no reset flop, so their change from the committed form's figures in the table comes from placement. Note that the wrapper's operand flops have no reset, so a stage 3 path that starts at a take-own or bidder flag is timed from a plain flop. In the unit those flags are reset flops, which only the whole-unit run (``timing-auction32``, below) times. The 8-port auction meets with +101.6 ps (``timing-auction8``), on a path from a stage 1 price copy through the value compare into a stage 2 group register, with about 0.6 ns of wire buffers.

Stage 3 cuts its pair compare into groups of five bits with kept carry terms, because synthesis maps the whole compare as a chain of eight OAI221 gates, and that form misses by 98.3 ps. ``key_less`` is kept in its written form, because a rewrite through a shared unsigned compare, which gives the same function, takes the 8-port auction to -128.9 ps on a stage 1 path (``timing-auction8``).

The whole 32-port auction misses by 2,740.9 ps over 707,254 cells and 96,335 flops (``timing-auction32``), with a total negative slack of 16,470 ns. Its synthesis took 35 minutes and the placement, buffering and timing 33 minutes and 4.3 GB, and global buffering added 150,493 buffers for 18,400 slew and 5,481 capacitance violations. The run kept no flop names, so its worst path (138 lines of report) is not named here. The timing step was stopped once to free memory for a layout and run again alone on the same netlist. Each stage meets alone in its wrapper, so the miss lies in what the wrapper leaves out (the wire between the stages, the reset flops and the contexts' held state), but which of these sets the path was not found. This is a first figure, and the unit has not been changed for it.

weight
~~~~~~

weight at 32 ports meets with +448.7 ps. Its row copies of the shift and boost are reset asynchronously and load on ``cfg_apply``. Each copy's enable also compares the copy with the staged value, which keeps synthesis from merging the copies.

Full-build synthesis
--------------------

``make synth`` synthesizes each unit flat on its own and keeps one netlist per unit, which every instance of the unit shares. The crossbar is one netlist per output (``chx_xbar_output``), and the auction is one netlist per stage inside a netlist of its own logic. Each unit netlist is timed alone with ideal ports. OpenROAD then places a buffer on every port of the unit (``buffer_ports``) and repairs the nets on its ports with buffers only (``repair_design -pre_placement``), as a chip flow does when it closes a block. A fresh OpenSTA times the buffered unit again and writes its timing model, because OpenROAD's own report after the repair was found to differ (+850.6 against +736.6 ps on one req_track netlist). The glue of the top is read with the models of the units it instances, its nets are buffered the same way, and OpenSTA times the paths between units. All of it is unplaced and without wires at the slow ASAP7 corner, with an ideal clock and data pins only.

Make decides what is rebuilt from each unit's RTL files and the synthesis steps (one Tcl file per step under ``syn/``). ``SYNTH_TOPS`` picks the builds and ``SYNTH_UNITS="UNIT..."`` builds and times only the named units, without the assembly. The 32-port build uses the ASAP7 register-file wrapper and its macros. You can run the 8-port build with ``-j2``. Run the 32-port build without ``-j``, because its largest steps take up to 4 GB each.

At 8 ports, ``make synth SYNTH_TOPS=chx_top_8p`` passes on this RTL with +533.1 ps assembled over 592,387 cells. The table gives a run from an empty build folder, which took 7.6 minutes with ``-j2`` and at most 0.5 GB beside a layout and other simulations. The cell counts of units whose RTL did not change moved by up to a few hundred between runs, and the slack of each unit with them, so the table gives the figures of this one run, and a run that keeps unit netlists from an earlier run can give another assembled slack.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells each
     - Port buffers each
     - Worst slack alone
     - With port buffers
   * - link_rx
     - 8
     - 19,417
     - 1,183
     - +973.8 ps
     - +973.8 ps
   * - link_tx
     - 8
     - 11,742
     - 1,127
     - +1,541.9 ps
     - +1,541.9 ps
   * - xbar_output
     - 8
     - 3,880
     - 4,652
     - +1,550.9 ps
     - +1,550.9 ps
   * - xbar, around its outputs
     - 1
     - 0
     - 8,362
     - +1,756.8 ps
     - +1,730.7 ps
   * - slot_ctl
     - 1
     - 33,741
     - 505
     - +1,276.6 ps
     - +1,243.9 ps
   * - fence
     - 1
     - 390
     - 147
     - +1,678.0 ps
     - +1,678.0 ps
   * - csr
     - 1
     - 30,736
     - 1,653
     - +1,140.7 ps
     - +1,140.7 ps
   * - req_track
     - 1
     - 43,936
     - 881
     - +898.7 ps
     - +898.7 ps
   * - weight
     - 1
     - 30,851
     - 4,175
     - +984.3 ps
     - +984.3 ps
   * - auction_value
     - 1
     - 22,292
     - 2,422
     - +1,083.8 ps
     - +1,083.8 ps
   * - auction_min_tree
     - 1
     - 851
     - 171
     - +1,135.9 ps
     - +1,110.3 ps
   * - auction_reduce
     - 1
     - 7,585
     - 1,711
     - +1,055.4 ps
     - +1,023.4 ps
   * - auction_increment
     - 1
     - 6,046
     - 1,761
     - +887.5 ps
     - +887.5 ps
   * - auction_assign
     - 1
     - 1,686
     - 1,002
     - +1,195.8 ps
     - +1,138.0 ps
   * - auction, around its stages
     - 1
     - 26,774
     - 1,234
     - +764.4 ps
     - +764.4 ps
   * - commit
     - 1
     - 11,036
     - 1,997
     - +1,370.1 ps
     - +1,370.1 ps
   * - credit
     - 1
     - 12,691
     - 1,668
     - +717.5 ps
     - +717.5 ps
   * - paths between units (14 glue cells, 61 buffers)
     -
     -
     -
     -
     - +533.1 ps
   * - chx_top_8p, assembled
     -
     - 592,387 in all
     -
     -
     - +533.1 ps

The assembled worst path runs between units, from slot_ctl's ``slot_answer_strobe`` into credit, whose timing model gives that input a setup time of 1,296.3 ps. The worst unit alone is credit. A second run with nothing changed rebuilds nothing.

At 32 ports, ``make -k synth SYNTH_TOPS=chx_top_32p`` passed on release 1.0's RTL. From an empty build folder it took 75 minutes on one job (1 minute of elaboration, 27 of unit synthesis and 47 of timing), and its largest process took 4.0 GB, which was OpenROAD buffering the ports of weight. After the last changes of commit and the auction, the rebuild of those units, the glue and the assembly took 51 minutes and 3.1 GB, and the table gives that run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells each
     - Port buffers each
     - Worst slack alone
     - With port buffers
   * - link_rx
     - 32
     - 19,416
     - 1,184
     - +824.6 ps
     - +824.6 ps
   * - link_tx
     - 32
     - 11,738
     - 1,127
     - +1,520.8 ps
     - +1,520.8 ps
   * - xbar_output
     - 32
     - 15,313
     - 17,018
     - +1,549.2 ps
     - +1,549.2 ps
   * - xbar, around its outputs
     - 1
     - 0
     - 66,406
     - +1,835.5 ps
     - +1,767.8 ps
   * - slot_ctl
     - 1
     - 163,007
     - 2,015
     - +1,082.3 ps
     - +1,052.3 ps
   * - fence
     - 1
     - 1,583
     - 579
     - +1,683.5 ps
     - +1,662.3 ps
   * - csr
     - 1
     - 102,177
     - 5,220
     - +1,060.9 ps
     - +1,060.9 ps
   * - req_track
     - 1
     - 54,180
     - 3,351
     - +878.7 ps
     - +878.7 ps
   * - weight
     - 1
     - 468,465
     - 66,036
     - +889.2 ps
     - +884.2 ps
   * - auction_value
     - 1
     - 350,337
     - 38,381
     - +1,045.4 ps
     - +1,032.5 ps
   * - auction_min_tree
     - 1
     - 3,399
     - 627
     - +510.3 ps
     - +510.3 ps
   * - auction_reduce
     - 1
     - 73,594
     - 17,912
     - +868.7 ps
     - +839.1 ps
   * - auction_increment
     - 1
     - 46,894
     - 7,765
     - +821.1 ps
     - +821.1 ps
   * - auction_assign
     - 1
     - 19,668
     - 4,710
     - +814.0 ps
     - +747.0 ps
   * - auction, around its stages
     - 1
     - 328,119
     - 17,119
     - +563.0 ps
     - +563.0 ps
   * - commit
     - 1
     - 87,268
     - 27,801
     - +715.3 ps
     - +709.8 ps
   * - credit
     - 1
     - 55,118
     - 6,488
     - +911.5 ps
     - +911.4 ps
   * - paths between units (38 glue cells, 110 buffers)
     -
     -
     -
     -
     - +627.9 ps
   * - chx_top_32p, assembled
     -
     - 4,123,839 in all
     -
     -
     - +510.3 ps

The assembled worst path lies inside the auction's min-tree stage. The 1,024-bit staged credit limit bus from csr to credit (``cfg_staged_credit_limit``) meets with +1,330.0 ps and the active limit bus beside it (``cfg_credit_limit``) with +1,316.4 ps. Both figures come from ``report_checks -through`` the pins of each bus, on the netlist and timing models of a release 1.0 run before its last commit and auction changes, which touch neither csr nor credit.

Note that release 1.0's commit met in this build (+709.8 ps), where ``make timing-commit32`` gave -554.8 ps for it. Most of that miss is wire buffers after global placement, and ``make synth`` places nothing, so its 32-port slack does not show that commit closes.

The unit timing models give each input pin a setup time that does not depend on the slew at that pin, so a path between units that arrives on a slow slew can be timed optimistically by the slew effect on the first port buffer.

Layout
------

``make pnr`` takes each unit alone through the OpenROAD flow on ASAP7 at the WC and BC corners, from one config (``syn/pnr/config.mk``) and one SDC. The unit table in ``syn/pnr/run.sh`` gives each unit's port count, core utilization, placement density, pin spacing and hold repair margin. ``make pnr PNR_UNITS=<unit>`` lays out one unit, and ``syn/pnr/report.py`` then reads its reports and fails on an unrouted net, a router DRC violation, negative setup or hold slack at either corner, or a missing report. Slack is in ps after routing and RC extraction with a propagated clock. Run time is the sum of the flow's stages and peak memory is that of its largest stage, both as ``report.py`` reads them from the flow's stage table.

Every row was laid out on the present SDC, whose minimum input delay is 20 ps, and on this RTL. The other units were laid out with six cores and up to three layouts at a time. link_rx was laid out with four cores beside other syntheses and simulations, with a load average of up to 23 on the machine's 8 cores. The kernel ended its first detailed routing for lack of memory, and the flow was run again from its global routing result, so its run time is the sum of the stages of both runs and is not comparable with the others.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Area (um2)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted nets
     - Run time (min)
     - Peak memory (GB)
   * - link_rx
     - per port
     - 22,964
     - 3,290.5
     - +504.9
     - +6.7
     - +993.0
     - +7.5
     - 0
     - 0
     - 71
     - 9.0
   * - link_tx
     - per port
     - 12,450
     - 1,850.9
     - +667.1
     - +8.6
     - +1,060.3
     - +11.8
     - 0
     - 0
     - 13
     - 6.1
   * - slot_ctl
     - 8 ports
     - 37,975
     - 5,963.1
     - +701.2
     - +12.7
     - +1,149.2
     - +16.0
     - 0
     - 0
     - 68
     - 14.4
   * - weight
     - 4 ports
     - 11,397
     - 1,366.9
     - +474.9
     - +9.2
     - +1,017.0
     - +11.7
     - 0
     - 0
     - 11
     - 7.0
   * - req_track
     - 4 ports
     - 16,014
     - 2,408.5
     - +636.4
     - +6.8
     - +1,128.7
     - +9.8
     - 0
     - 0
     - 23
     - 6.7
   * - xbar
     - 4 ports
     - 21,082
     - 3,276.1
     - +1,072.6
     - +32.9
     - +1,348.4
     - +14.4
     - 0
     - 0
     - 23
     - 8.4
   * - commit
     - 8 ports
     - 14,069
     - 1,885.3
     - +791.0
     - +2.3
     - +1,112.0
     - +7.7
     - 0
     - 0
     - 19
     - 6.0
   * - credit
     - 8 ports
     - 18,492
     - 2,128.7
     - +289.3
     - +12.1
     - +906.0
     - +12.1
     - 0
     - 0
     - 29
     - 6.3
   * - fence
     - 8 ports
     - 637
     - 72.0
     - +1,199.4
     - +26.3
     - +1,367.0
     - +15.6
     - 0
     - 0
     - 2
     - 1.6
   * - csr
     - 8 ports
     - 36,332
     - 4,842.4
     - +458.0
     - +29.1
     - +968.8
     - +17.4
     - 0
     - 0
     - 34
     - 11.9
   * - auction
     - 4 ports
     - 21,927
     - 3,103.9
     - +499.0
     - +6.0
     - +1,204.9
     - +11.7
     - 0
     - 0
     - 24
     - 8.2

Every row is clean.

Hold repair
~~~~~~~~~~~

The flow repairs hold after clock tree synthesis and again after global routing, on estimated parasitics, until every path has at least the unit's hold repair margin. Detailed routing then takes a few ps from some paths at BC, mostly through a slower clock leaf at the capture flop. This matters in xbar, whose output register takes the previous stage's Q with no logic between them (``group_word_s1_q`` to ``xbar_tx_word``), so its hold slack is set by clock skew alone.

xbar repairs to 20 ps. With a margin of 0 ps, and again with 5 ps, no hold buffer was inserted and one of these paths missed BC hold by 0.016 ps after detailed routing. With 5 ps the worst of them had +5.1 ps after global routing, just above the margin. With 20 ps the repair inserts 159 hold buffers (106 after clock tree synthesis and 53 after global routing), and the worst BC hold slack after routing is +14.4 ps on the same kind of path. csr and the auction repair to 5 ps, and the other units to 0 ps. On the present SDC the repair inserted hold buffers in link_rx (57, all after clock tree synthesis) and commit (14) and none in the other units but xbar.

Layout sizes
~~~~~~~~~~~~

A unit past 40,000 cells at 8 ports is laid out at 4 ports, as the requirements allow. The flow synthesizes without ABC, so its cell counts are higher than those of ``make timing``. The counts below come from the flow itself at 8 ports. Each unit elaborates at 4 ports (Verilator lint with ``-GNPORTS=4`` and its checkers), and its port count is set in the unit table.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at 8 ports
     - Counted after
     - Laid out at
   * - xbar
     - 53,148
     - synthesis
     - 4 ports
   * - req_track
     - 54,055
     - synthesis
     - 4 ports
   * - weight
     - 42,549 (36,736 after synthesis)
     - clock tree synthesis
     - 4 ports
   * - auction
     - 67,190
     - synthesis
     - 4 ports
   * - csr
     - 32,450
     - synthesis
     - 8 ports

At 8 ports xbar has 8,364 pins, which two tracks apart need a core of about 200 um a side. At 10% utilization that core was 76,000 um2, far more than the router can hold in memory. At 4 ports its 4,184 pins fit in the 7,352 pin slots of a 40% core when they are placed one track apart, so xbar's row in the unit table gives 40% utilization and one track, and the router connects them with no DRC violation.

Run time and memory
~~~~~~~~~~~~~~~~~~~

A unit is limited by the memory of detailed routing, which holds the most of any stage and grows with the core area. With six threads it took 6.1 GB for link_tx (5,764 um2 of core), 11.9 GB for csr (11,351 um2) and 14.4 GB for slot_ctl (14,533 um2), and with four threads 9.0 GB for link_rx (10,427 um2). Small cores need more per um2 (7.0 GB for weight at 4 ports, 3,112 um2, and 8.4 GB for xbar at 4 ports, 7,303 um2). Six threads took about 1 GB more than two to four threads on the same unit. Global routing held under 1.4 GB on every unit. Keep the layouts that run together within about 17 GB of the peaks in the table, and keep other large builds off the machine while they route, because the kernel ends the largest process when memory runs out.

At 8 ports weight has 42,549 cells after clock tree synthesis on 11,746 um2 of core, and its global routing took 6 minutes and 1.3 GB. Its detailed routing would need about 11 GB, so weight is laid out at 4 ports.

csr is laid out at 8 ports, because its 32,450 cells after synthesis are below the 40,000-cell limit, and its detailed routing took 21 minutes with six cores. The auction at 4 ports (7,662 um2 of core) routed in 17 minutes with six cores and 8.2 GB.

The router's first pass leaves 0.2 to 0.3 violations per cell (link_rx 4,492 on 22,964 cells, link_tx 2,343 on 12,450, slot_ctl 12,390 on 37,975, credit 4,411 on 18,492, commit 3,403 on 14,069, and at 4 ports weight 2,531 on 11,397, req_track 3,464 on 16,014, xbar 3,904 on 21,082 and the auction 6,187 on 21,927, and csr 10,278 on 36,332 at 8 ports), mostly conflicts between the access wires of two pins of one multi-input cell, with M2 end-of-line keep-outs the largest group (``syn/pnr/first_pass_drc.tcl`` sorts them). Later passes repair them: slot_ctl went from 12,390 to 1,785, 1,006, 9 and 0 in five passes, 39 minutes of detailed routing with six cores. Cell padding and a higher M2 layer adjustment did not remove them on fence. A lower placement density or core utilization was not tried, because it enlarges the core and with it the router's memory, which limits the layouts more than their run time does.

The unit SDC times every port against one clock leaf of the unit's own tree (520 ps maximum, 20 ps minimum input and -10 ps minimum output delay), which assumes a balanced chip-level clock tree. With 10 ps of hold uncertainty, the -10 ps output minimum lets a unit change an output 20 ps after its clock, which is the input minimum of the unit that receives it, so the hold budgets of two units meet. The fast-corner SIMPLE library is a newer release than the slow-corner one, and OpenSTA drops one arc per input of its XOR2, XNOR2 and half-adder cells (warning STA-1111). The dropped arc is the unconditioned one, and it lies between the two conditioned arcs that are timed at every point of its tables, so the BC figures are not affected.

Gate-level checks
-----------------

The flops of the netlist are simulated with ``dv/gate/chx_asap7_flops.v``, nonblocking models of the two flop types the netlist uses, because Verilator 5.052 lets the platform's table-based flop models take the new output of the flop before them on the same clock edge. The combinational cells are the platform's own models.

``make gate-test`` runs every case of ``test_top_datapath``, each in its own simulation from reset, on one simulator build. These cases drive and read the top's ports only. The scheduling, age and fence tests cannot run on the netlist, because they read the auction's context flops by name (``dv/tb/public.vlt``) and synthesis does not keep those names.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Target
   * - The 8-port netlist of this RTL, from unknown state in Icarus: valid and start-of-cell on every port, the APB ready and error, the interrupt and the trace valid known in the last 8 of 16 reset cycles and in each of 400 cycles after release
     - passed, and the run without reset showed unknown outputs first. 11.9 minutes and 6.6 GB, beside a layout and other simulations
     - ``make gate-reset``
   * - ``ports_come_up`` on the same netlist in Verilator
     - passed: every port DOWN without the admin enable and UP in slot 323, 19 slots after it. 6.2 us simulated in 22.4 s
     - ``make gate-test``
   * - ``no_data_without_admin_enable``
     - passed: no grant and no data cell with every port disabled. 3.2 us simulated in 11.7 s
     - ``make gate-test``
   * - ``forwarding_and_accounting``
     - passed: every port UP in slot 22, and 4,745 data cells at load 0.3, each delivered once to its own output, with the accounting held at slot 2,160. 18.0 us simulated in 68.8 s
     - ``make gate-test``
   * - ``shortest_loop_latency``
     - passed: at L = 2 with the cards at phases 0 to 2, all 3,872 offered cells delivered with the accounting held. 7.9 us simulated in 27.0 s
     - ``make gate-test``
   * - ``longest_loop_latency``
     - passed: at L = 64 with the cards at every phase, all 3,872 offered cells delivered with the accounting held. 9.0 us simulated in 31.6 s
     - ``make gate-test``
   * - ``credit_with_egress_held``
     - passed: every output took 5 and 3 cells of its two classes with the egress held, and all 256 cells were delivered once it drained. 3.6 us simulated in 12.1 s
     - ``make gate-test``
   * - link_rx and link_tx unit tests on their own synthesized netlists in Verilator
     - 21 of 21 and 5 of 5 passed. 7.7 minutes and at most 2.6 GB in one process, beside a CI run
     - ``make gate-test-port``

The twelve unit libraries of ``make gate-test`` are built two at a time, and they take nearly all of its time. On this RTL the run was stopped once, to free memory for a layout, and run again on the libraries that the first run had built, so its 8.7 minutes and 1.1 GB do not include every library build. Verilator gave 18 UNOPTFLAT warnings on the glue and link_rx netlists in that run and no error.

Scheduler findings
------------------

The 32-port auction unit case ``dominant_row`` finds no converged matching in 60 slots, and the bit-exact model agrees (``dv/model/auction_memory_study.py``). Its prices neither cycle nor grow (the largest is 639 and none saturates). Only the heavy row is held, for 8 slots, and the 31 light rows (weights 0 to 20) are drawn again in every cycle. After a heavy row moves on, its favourite output stays priced beyond the light rows' reach, and no light row bids for it until every other output has been raised to within about 20 of it. From its carried prices a matching needs 5 to 2,958 iterations to seat all 32 inputs, where the hardware runs four, and 44 of the 60 matchings leave such an output unowned. From zero prices, 10 of the 60 would converge in four iterations. Neither a tie pointer shared by all inputs nor a fixed tie order helps (1 of 60), so the tie rule is not the cause. On light rows held still for 128 matchings the carried prices settle 5 at 32 ports, against 122 for weights of 0 to 8,191. At 8 ports the case converges only in its first matchings after reset (6 of 300, all in the first 8 slots). ``test_model`` (``make test``) asserts these figures.

Occupancy misses its target of 1.5 times the max-weight reference at every load. A max-weight matcher that sees the same loop delays holds 109.3, 152.7 and 252.8 cells at loads 0.90, 0.95 and 0.98, so the loop's delay alone misses the target at 0.90 and 0.95 (``make test-sched-long``). A forecast of arrivals raised occupancy at every load in the loop model and is not built.

Figures on this RTL
-------------------

This RTL differs from the one before it only in link_rx, which counts every slot without a cell in the run of lost headers. ``make synth SYNTH_TOPS=chx_top_8p`` from an empty build folder, ``make pnr PNR_UNITS=link_rx``, ``make gate-reset``, ``make gate-test``, ``make gate-test-port``, ``make timing-link_rx`` and ``bash .ci/run`` on a clean clone (lint, elab, test, formal, mutants and coverage) were run on this RTL.

These were run on link_rx's RTL of one or two changes before, in which no other unit differs: ``make timing-commit8`` and ``make timing-commit32`` (commit with two matchings in flight), ``make timing-auction8`` and ``make timing-auction-stages`` (auction with its stage reset), ``make timing-mc_track8``, the layout of every other unit in the layout flow (``make pnr``), the 32-port unit netlists of csr and the auction stages (``make synth SYNTH_TOPS=chx_top_32p SYNTH_UNITS="auction csr"``, timed alone, unplaced) and ``make model``. ``make timing-mc_track32`` was run on the MC tracker's RTL before its last change, which gave each input its own copy of the fence masks.

These stand as measured on release 1.0's RTL: ``make test-sched-long`` at loads 0.90 and 0.98 (load 0.95 runs in ``make test``), the long cases of ``make test-full`` that the README does not name as run on a later RTL, the whole 32-port ``make synth``, and the unit timing rows of credit, csr and the other units whose RTL did not change.

Known issues
============

Every test of ``make test`` passes, every feature of the specification is
built, and every performance target is met on both builds (README, Measured
results). dv/tests/known_failures.txt and formal/known_failures.txt are
empty, and ``make coverage`` meets its line, branch and cover point targets
(verification plan, Coverage). The table below lists the targets and checks
that are missed, unmet or skipped, and the weaknesses found by tests, models,
proofs and reasoning. A figure names the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 12 30 40 18

   * - kind
     - item
     - reason
     - best figure
   * - missed target
     - ``make ci`` takes more than half an hour on 8 cores, and would take
       more than the 120 minutes of CI on 2 cores.
     - ``coverage`` (133 CPU-minutes) and ``test`` are the longest steps.
       Most coverage time goes to directed enterprise tests whose length is
       part of what they check (pi_formats 469 CPU s, pi_tag_misses 410).
       No run on 2 cores was made, and the figure there is CPU time over two.
       The longest proof run, ``cpl_cover`` (238 CPU s), was not shortened.
     - 36 min 49 s and 286 CPU-minutes on 8 cores (``make ci``), so at
       least 143 minutes on 2
   * - weakness
     - Assertions cost more simulation time than their count explains.
     - Folding the per-entry assertions cut ``cq_stall`` (enterprise) from
       80.8 to 65.3 billion instructions (58.2 without assertions, counted by
       cachegrind on its ``make test`` run), but
       ``fn32_equal`` still took 89 s with assertions against 52 s without.
       The cost has not been found.
     - 89 s against 52 s (``make test`` script)
   * - missed target
     - ``make synth`` fails on ``tnv_cmd`` by ideal-clock slack, on the path
       from ``u_fetch.u_order.rd_ptr`` into the entries' ``ent_need`` bits
       (41 cells).
     - The miss stays after eight synthesis runs, each mending paths that
       an earlier run showed short. The paths left pass through nets of high fan-out whose buffers
       synthesis leaves to layout. ``tnv_cmd`` passes ``make pnr``.
     - -39.9 ps now, -29.3 ps in an earlier run (``make synth``), 3.6 ps by
       the layout estimate
   * - missed target
     - ``make synth`` fails on the client top, inside ``tnv_cmd`` from
       ``u_fetch.ent_consumed`` into ``u_out.u_front.item_wait_q``
       (49 cells).
     - Inside the tops the slack of a path differs from that of its unit
       alone by 200 to 650 ps, and the worst path has moved between units
       in nearly every run.
     - -60.8 ps (``make synth``), 2.2 ps by the layout estimate
   * - missed target
     - ``make synth`` fails on the enterprise top, inside ``tnv_qctx`` from
       ``u_cq_ram.g_macro.read_q`` into ``s3_cq`` (51 cells).
     - ``tnv_qctx`` alone meets this path with 44.5 ps. No attempt has been
       made at it inside the top.
     - -101.0 ps (``make synth``), 25.5 ps by the layout estimate
   * - missed target
     - Inside the enterprise top, the ``tnv_arb`` pick misses from
       ``sq_parked`` into ``l1_marked``.
     - A two-stage level one met (204.9 ps alone) but was taken back,
       because under Verilator ``unit_arb_enterprise`` then saw its turn
       test fetch 31, 31 and 28 times (spread of 2 allowed) and
       ``slot_sgl_chase_enterprise`` took 20,460 cycles against 20,000.
       Hierarchical synthesis of the top moved its worst paths elsewhere
       (172.5 ps short), so synthesis stays flat.
     - -41.9 ps after three attempts (``make synth``)
   * - missed target
     - ``tnv_be`` does not pass ``make pnr``.
     - Its router passes stay between 6,000 and 10,000 violations, nearly all
       M4 spacing at macro pin edges, until the closing step, which the
       runs did not reach for lack of machine time. ``make pnr-tnv_be`` was
       stopped after 11 passes (6,648) and after 13 passes at 30 %
       utilization (6,727). That placement, routed outside ``make pnr`` and
       stopped at 20 passes so that the closing step ran, left 5 violations
       on M4 and one net unrouted. A full run at the lower utilization is
       not in pnr/config.mk yet.
     - 2,584 violations with five passes (``make pnr-tnv_be``), 5 and one
       unrouted net by the detailed route step alone
   * - missed target
     - ``tnv_dma`` does not pass ``make pnr``.
     - With 64 passes the count does not converge. Nearly all violations lie
       within 3 um of a macro pin edge, most of them M4 spacing between pin
       wires and fixed shapes (13,549 of 16,456 after the eleventh round).
       A run with the M6 keep-out was killed when the machine ran out of
       memory, and its rerun on four cores was stopped after 16 rounds.
     - 4,258 with five passes (``make pnr-tnv_dma``), 13,600 to 16,200
       after 16 rounds with the keep-out
   * - unmet check
     - ``make pnr`` has not been run as a whole.
     - It was run unit by unit through ``pnr-<unit>``, on one to three
       cores of a shared machine.
     -
   * - unmet check
     - The client top has not been laid out.
     - Lack of machine time. By the unit runs (5.3 GB at most, for
       ``tnv_dma``) it fits in far less than 24 GiB, so it is meant whole.
     -
   * - unmet check
     - The enterprise top is not laid out whole.
     - Its 967,000 cells are beyond what one run on this machine takes in an
       hour. The reset synchronizer and ``cfs_set_all`` gate of ``tnv_top``
       are therefore in no enterprise layout.
     -
   * - unmet check
     - The ``tnv_arb`` layout figures come from its RTL before the present
       timing changes.
     - The layout was not run again after those changes.
     -
   * - skipped check
     - No IR drop analysis has been run on any layout.
     - The M6 keep-out takes stripe pieces off every macro pin edge. Only
       connectivity was checked (check_power_grid on the routed
       ``tnv_dptr``).
     -
   * - unmet check
     - The queue context proof is closed at small sizes only.
     - ``qctx`` has two queues and five requesters, ``qctx3`` three queues,
       two requesters and bases below 64 KiB. At three queues with five
       requesters and full bases two of eleven tasks closed, the requester
       budget task had not finished after five minutes and eight were not
       run.
     - k-induction at depth 1 (``make formal``)
   * - unmet check
     - The queue context proof leaves out the real AER flow.
     - It assumes that UNRESERVE gives back only a reservation no command
       holds.
     -
   * - unmet check
     - A completion entry whose POST result has interrupts on has no proved
       bound.
     - While the MSI-X request queue is full its slot does not ask for the
       entry grant, and the arbiter can pass it over each time. Found by
       reading the RTL. A cover reaches one such pass, and no trace shows
       an entry held for ever. ``cpl_live`` and ``cpl_lane`` bound only
       entries with interrupts off.
     - 43 cycles (``cpl_live``) and 132 cycles (``cpl_lane``), interrupts
       off (``make formal``)
   * - unmet check
     - A RESERVE that finds its CQ full has no bound.
     - It waits for the host to return credit.
     -
   * - unmet check
     - The ``tnv_cpl`` proof of one entry per command follows one request.
     - It closes by k-induction at depth 4 for one request from RESERVE and
       POST to its entry. It assumes no completion request of a tag comes
       in the cycle in which that tag's entry is written, which ``tnv_cmd``
       can now do through its output register. Whether a top-level test
       reaches that cycle was not checked.
     -
   * - unmet check
     - The simulator twins of the bound proofs check only their last step,
       and the lane twin ``a_lane_turns`` has not been seen to fail.
     - On a copy of ``tnv_cpl`` whose lane register waits until every slot
       is free, ``aer_admin_cq2`` and ``random_mix`` did not fail it.
     -
   * - unmet check
     - The tag pool, back-end tag order and ``tnv_be`` release queue
       proofs hold at small sizes only.
     - Four tags at depth 6 for the pool, two and four tags at depth 8 for
       the back end.
     -
   * - unmet check
     - "No host request after enable falls" rests mostly on induction at
       the end of a reset window.
     - A reset takes about 44 cycles, so the bounded run at depth 48 reaches
       a window's end only in its last steps. The proof covers ``tnv_rst``
       with the host engines and two functions, bounded and by k-induction
       at depth 4.
     - 48 cycles bounded (``make formal``)
   * - unmet check
     - The mutant table holds 31 rows against the 30 planned, and M19
       survives.
     - The rows of ``tnv_fn`` were drawn three instead of two. M19
       (``tnv_dma_h2b``, aligner input valid with the order queue empty) is
       accepted as equivalent, because the item offered then has no byte,
       segment start or flush.
     - 30 of 31 killed (``make mutants``)
   * - unmet check
     - ``make model`` can exceed its five minutes on a loaded machine.
     - At a load above 70 on 8 cores ``qctx_pipe`` and ``queue_proto``
       were stopped at five minutes. At a load near 20 both finished with
       no error.
     - 208 s and 175 s (``make model``)
   * - skipped check
     - The context pipeline model has one CQ.
     - Two CQs did not finish. A CQ number changed by a CreateSq ahead is
       checked only by directed cases of the ``tnv_qctx`` testbench.
     -
   * - skipped check
     - The queue protocol model is too small to reach the DR-1 case (SQHD
       given as the fetch head).
     - The top-level tests cover DR-1.
     -
   * - skipped check
     - The ``queue_delete`` model never leaves a Compare alone after its
       REWIND.
     - A REWIND that finds the head moved always has the later fetch that
       moved it, so the late buffer push-out is not reached. Its late and
       front buffers hold one completion each against 8 and 2 in the RTL.
     -
   * - skipped check
     - The planned reset sequencer cases (Abort, deletion and shutdown while
       a fused pair is split, and a shutdown or FLR of one function while
       another is reset) are not written.
     - They are listed in the verification plan (Planned cases). The split
       pair under a reset, a shutdown and a deletion is driven at the top
       level by reset_fused_split, shutdown_fused_split and
       delete_fused_split.
     -
   * - weakness
     - A command run by a mover completes without waiting for the CONSUME
       over its slot, so a Delete I/O SQ can complete while that CONSUME is
       still in ``tnv_cmd`` and later reaches a deleted or new SQ.
     - The RTL relies on the CONSUME leaving a few cycles after the take,
       not on a count. The ``queue_delete`` model finds it in eight steps
       when the movers may run that fast. delete_last_before_consume found
       no late CONSUME (closest entry two cycles before the Delete's).
     -
   * - weakness
     - A fifth fused command waiting for a refetched partner completes with
       Missing Fused Command.
     - ``tnv_cmd`` has 4 places for such commands.
     -
   * - weakness
     - When the late buffer of deleting-SQ completions is full, a Compare
       left alone by its REWIND pushes out the oldest completion, which
       leaves without waiting for its CONSUME.
     - The Compare may take the late buffer only. No test reaches this
       case.
     -
   * - weakness
     - A deleting SQ's SQE is sent back to be read again while the late
       buffer (8 entries) is full.
     - Each costs a host read, and during a slow refetch the same SQEs can
       go back several times. Not measured. A fused command whose partner
       is read back waits for the late buffer instead, which no test
       reaches.
     -
   * - weakness
     - The REWIND rule (no SQE of an SQ taken while its REWIND result is
       outstanding) is shown by the ``tnv_cmd`` testbench only.
     - The Write needs about 10 cycles where the REWIND result takes about 9,
       so the Write always finds the link. With the rule out (``make
       planted``, P3) rewind_partner_race, rewind_refetch_race, rewind_hold
       and rewind_fetch_whole pass. It would show at the ports if the
       REWIND's way to the queue context grew by two cycles. The CONSUME
       rule is caught by delete_consume and delete_refetch (P4).
     -
   * - weakness
     - An FLR_REQUEST that meets a controller reset's done report is caught
       only inside ``tnv_rst``.
     - Undoing its takeover (``make planted``, P6) changes nothing at the
       ports, and flr_reset_end cannot tell a request in the reset's last
       cycle from one just after, so only flr_at_done of ``unit_rst``
       catches it.
     -
   * - weakness
     - The EVENT_ACK of an AER completion can go out while the completion
       still waits for room in a full admin CQ.
     - A controller reset can then discard the entry after firmware had its
       EVENT_ACK. The specification says both that EVENT_ACK is sent as the
       AER completes and that it carries the DW0 of the entry written, so
       aer_full_fns counts the acknowledgements only after every entry is
       written and allows one for the discarded entry.
     - 20 EVENT_ACKs against 13 entries with room (aer_full_fns, seed 1)
   * - weakness
     - The coalescing state RAM of ``tnv_cpl_coal`` is not cleared after
       reset.
     - From unknown values msix_change_pending and coal_basic fail
       ``a_one_writer`` and ``a_raise_reads_state``, and they pass from the
       random start state of ``make test``. Whether an unwritten vector can
       start a scan write or an interrupt was not checked.
     -
   * - weakness
     - Parked Delete I/O SQ commands are released after a reset by a sweep
       of the function's I/O queues, one SQ a cycle.
     - The reset waits up to ``io_q_count`` cycles more (64 by default). A
       Delete that parks after the reset and before CSTS.RDY rises ends as
       aborted. No top-level test deletes an SQ with commands in flight
       during a reset of its function.
     -
   * - weakness
     - ``tnv_cmd`` reads no SQE of a stopped function again.
     - It relies on ``tnv_arb`` taking the refetches it asked for before the
       stop.
     -
   * - weakness
     - delete_refetch checks the SQHD only of entries written after the
       Delete's SQE returned.
     - A Compare at the tail that completes with Missing Fused Command before
       the Delete arrives is not of a deleting SQ, and the specification
       lets its SQHD stay short of its slot.
     -
   * - weakness
     - A deliberate fault in the decrement of ``tnv_cmd_fn_count`` is caught
       by ``unit_cmd`` but not by ``unit_cmd_enterprise``.
     - The enterprise variant drives the admin executor alone, so it does
       not reach that rule, nor does the random initial state reach the
       executor there.
     -
   * - weakness
     - ``tnv_cmd`` returns a freed tag's credit one cycle later than a
       direct read would.
     - The tag's function is read from a table of its own (eight
       ``fakeregfile_128x64`` macros in the enterprise build, 6 of 64 bits
       used).
     -
   * - weakness
     - An Abort whose target is killed before ``tnv_be`` answers only once
       the target's entry is posted, and the admin executor runs no other
       admin command meanwhile.
     - The wait lasts while ``be_req`` is held or the target's CQ is full.
       The specification does not say whether a message presented on a held
       ``be_req`` is queued ahead of the target, so abort_before_be and
       abort_full_cq accept both outcomes. In abort_full_cq (seeds 1 to 4)
       neither completes before ``be_req`` is released. A Delete that meets
       a command queued for ``be_req`` uses the same kept kill, which only
       ``unit_rst`` and ``unit_be`` reach.
     -
   * - weakness
     - In ``tnv_be`` a Compare that gets DONE without a GRANT fails its
       fused Write even when the DONE is a success.
     - A fused half still in the output register answers a kill with
       ``KillUnknown``, so it is marked only on a later try and may by then
       be ``KillLate``.
     -
   * - weakness
     - The tag walk after FLUSH_DONE takes ``num_tags`` cycles whatever the
       number of tags held, and two FLUSH_DONEs during one walk restart it.
     - The walk visits every tag. The specification's Controller reset
       example (about 20 cycles plus one per queue) leaves the walk out.
     - CSTS.RDY 0 about 414 cycles after FLUSH_DONE on the client build
       and 1,180 on the enterprise build (flr_reset_end)
   * - weakness
     - ``tnv_arb`` picks nothing in a cycle in which any function's CC.EN,
       CSTS.RDY, CC.SHN, CC.AMS, ``fn_quiesce`` or ``ctrl_reset`` changes,
       nor in the cycle after ``fn_map`` changes.
     - A design choice of the pick (Unit interfaces, Fetch). Set Features
       weights and bursts also take effect a cycle late. The lost cycles are
       not measured.
     -
   * - weakness
     - The ``tnv_arb`` pick sees tag credits and tag flags a cycle late, and
       a function's tag counts see a returned credit two cycles after
       ``tag_return``.
     - This keeps their fan-out off the pick tree. A FETCH limit can fall
       short of the free tags, the admin reserve is held back, a group whose
       winner lost its tags is passed over one more cycle, and an SQ at its
       function's quota can win level one for up to three cycles while the
       other SQs of its group wait.
     -
   * - weakness
     - A pair fetch split at the wrap sends its first read a cycle late, and
       a Fetch result arriving as the read before it leaves goes out a cycle
       later.
     - Only an empty output register of ``tnv_arb`` takes a result
       directly.
     -
   * - weakness
     - No test measures function shares while fetches are cut short by tags
       or quotas.
     - The share test of the ``tnv_arb`` enterprise testbench keeps the tag
       pool full, and arb_fn32_rr and arb_fn32_wrr hold at most 127 and 32
       of 1,024 tags. The specification leaves the order of functions free,
       so shares are judged against the ``tnv_arb`` rule of the unit
       interfaces.
     -
   * - weakness
     - With AB 7, arb_fn32_rr never sees more than 8 SQEs in a row from one
       SQ, so a burst above 8 carried on to later rounds is not shown.
     - The specification bounds a burst only from above, and the test
       checks that bound.
     -
   * - weakness
     - Coalescing state uses 21 of every 64 bits in two RAM copies and takes
       10 of the 27 macro tiles of ``tnv_cpl``.
     - Packing four vectors into a word needs a write mask in the RAM
       wrapper.
     - 27 macros (``make synth-tnv_cpl``)
   * - weakness
     - The coalescing scan compares 8-bit tick numbers, so a vector it could
       not visit for 256 ticks (25.6 ms) waits another 256.
     - The tick number wraps.
     -
   * - weakness
     - The coalescing scan's forwarding of a state write from the cycle
       before is not reached by the coalescing testbench.
     - Its requests stay clear of the passes after each tick. It also drives
       17 vectors a function, so other FN_CONFIG layouts reach coalescing
       only through top-level tests.
     -
   * - weakness
     - Turning coalescing on makes a function's interrupt requests, and
       those of other functions queued behind them, wait for the fill of its
       vectors' enables.
     - The fill is redone only when the setting changes or the function goes
       live, which relies on FN_CONFIG never changing a ready function's
       vectors (``tnv_be`` drops such an FN_CONFIG, and an assertion checks
       the enables). The wait is not measured.
     - up to 577 cycles in the enterprise build, by reasoning
   * - weakness
     - MSI-X table accesses wait out the table clearing sweep after reset.
     - The table RAM is cleared by a sweep after reset, one vector a
       cycle.
     - 65 cycles (client), 544 (enterprise)
   * - weakness
     - A function's AER completions pass ``tnv_cpl`` one at a time, and a
       lane takes the end of its slot a cycle late.
     - A second AER completion waits in ``tnv_cmd`` while the first waits
       for room. The wake by a credit result in the lane's late cycle is not
       aimed at by any test.
     -
   * - weakness
     - AERL 3 allows at most four waiting AER completions per function.
     - slot_aer_park therefore needs two functions to fill the slots.
     -
   * - weakness
     - An FN_CONFIG taken during a function's enable sequence leaves the
       admin CQ with the vector of the ``vec_base`` read at its start.
     - The specification allows and applies such an FN_CONFIG. No test
       sends one at that moment.
     -
   * - weakness
     - No top-level test sends an FN_CONFIG whose ranges overlap another
       function's.
     - The overlap fault is shown by the ``tnv_fn`` testbench only.
     -
   * - weakness
     - In fn32_unequal function 23 has no probe of Create I/O CQ with the
       vector past its range.
     - Its single queue is in use. The Interrupt Vector Configuration probe
       covers that vector.
     -
   * - weakness
     - In the enterprise build two functions that fill their 8 walks and 8
       deferred entries of ``tnv_dptr`` hold up every other function's
       transfers until a walk ends.
     - A third function's transfer finds no walk and no entry and holds
       ``xfer_ready`` low. One such function alone leaves 8 walks and
       8 entries to the others.
     - 18,020 cycles against the bound of 20,000 (slot_sgl_chase,
       ``make test``)
   * - weakness
     - In the enterprise build one function's looping SGLs can hold all 8 of
       its walks, so its own PRP commands wait.
     - The specification's caps promise no more. sgl_loop_walks and
       sgl_mover_park run on the client build only.
     -
   * - weakness
     - Chasing walks with the same work end together, each as late as the
       last.
     - Chase tokens go round the waiting walks in turn. Handing them to the
       oldest walk was not tried. sgl_mover_park allows 120,000 cycles
       without a completion instead of 60,000.
     - about 80,000 cycles for 12 walks of 64 segments against 26,000 alone
       (client, sgl_mover_park)
   * - weakness
     - Two functions chasing with 2 tokens each keep them, and a third
       function's chasing walks wait.
     - The wait ends when one of those chases ends, for a looping SGL at the
       64-segment limit.
     -
   * - weakness
     - A buffer beat shared by two segments is written or read twice, and a
       walk is parked whenever the mover channel has no segment ready.
     - Every segment is its own buffer region in ``tnv_dma``, and parking
       does not wait even one cycle, so walks switch more often than they
       need to.
     -
   * - weakness
     - The buffer-to-host mover starts a walk's next transfer only after the
       last beat of the previous one has left its aligner.
     - A design choice of the mover (Unit interfaces). Not measured.
     -
   * - weakness
     - With interleaved walks, a protected block split by a page boundary is
       often read and checked twice.
     - The buffer-to-host mover keeps a protected transfer open into the
       next segment only when that segment is the walk's own and already
       waiting, and only from a block whose metadata starts a beat. No rate
       test interleaves protected Reads.
     -
   * - weakness
     - A plain segment after a protected one waits until ``tnv_pi`` has
       passed the protected segment's last host beat.
     - The buffer's read data stalls for the unit's latency at each change.
       Found by reasoning, not measured.
     -
   * - weakness
     - A Read or Compare of a separate format with PI reads the metadata
       region twice, and its bit bucket data segments read their blocks.
     - Once for ``tnv_pi`` with the data segments and once for the metadata
       segments. Found by reasoning. No rate test reads separate metadata.
     -
   * - weakness
     - A slow burst of the host write engine holds every later data burst,
       other Reads' included, and each burst waits for its last beat before
       its AW.
     - The burst buffer keeps the buffer-to-host mover's order. This costs a
       Read about one burst of latency. Found by reasoning, not measured
       beyond the rate tests.
     -
   * - weakness
     - A Write stay that parks in the middle of a buffer burst pads the rest
       with empty strobes.
     - Walks that interleave often within one 4 KiB page then cost buffer
       write bandwidth. No rate test interleaves PI walks.
     -
   * - weakness
     - A protected Write whose walk fails before its region is full adds the
       time of its metadata writes to its end.
     - It closes the region, waits for the metadata writes and sends an
       empty region to carry its status. Only failing Writes take this path,
       and no test measures it.
     -
   * - weakness
     - The guard store of the host-to-buffer mover holds 512 guards per walk
       (the 512 blocks of 512 bytes that MDTS allows), and a Write whose
       walk fails before its metadata leaves its guards unchecked.
     - A longer transfer would overwrite the first guards, which only the
       assertion ``a_block_in_range`` reports. The failed Write's status is
       the walk error anyway.
     -
   * - weakness
     - Several timing changes keep the behaviour and have no test of their
       own.
     - The synthesis figures and the unchanged tests are their evidence,
       and most are compared by assertions with the logic they replace.
       Three move cycles at a port with only the existing tests: ``tnv_cmd``
       offers a refetch at most every other cycle and can hold two on its
       channel, a gated piece of ``tnv_dma``'s read engine that arrives as
       the order head leaves drains a cycle later, and the AR register takes
       a gated piece's fields behind a low valid.
     -
   * - weakness
     - ``tnv_qctx`` trusts its requesters.
     - A POST without a reservation, or a REWIND after its slot's POST, is
       caught only by simulation assertions.
     -
   * - weakness
     - A Read or Compare with PI that also meets a host read error may end
       with either status in the top-level model.
     - The specification gives the order of the two only for Writes.
     -
   * - weakness
     - The random and corrupted PI runs read media only with the tags that
       valid commands write.
     - A type 2 block read through a different but consistent ILBRT is
       covered only by ``pi_type2_type3``.
     -
   * - weakness
     - ``corrupt_pi_list_error`` reaches a PRP list only when PRP1 is more
       than 800 bytes (512 + 16) or 912 bytes (512 + 8) into its page.
     - With ``+offset=0`` or ``+offset=64`` PRP2 is a data pointer, and the
       protected Read of NSID 15 that the test expects to fail succeeds.
     -
   * - weakness
     - shutdown_in_enable cannot see the cycle in which CSTS.RDY is set while
       an SHN write waits for the enable.
     - The slave takes no access until that write is answered, so the test
       bounds SHUTDOWN from the first CSTS read that returns RDY 1, which
       comes 17 cycles after the enabling write against 13 to 16 without
       the SHN write.
     - SHUTDOWN 7 cycles after that read, 8 to 11 after the RDY cycle
       (``make test``, both builds)
   * - weakness
     - ``a_drain_exact`` does not count the event channels, ``kill_req``,
       ``kill_tag``, ``tag_return``, ``msix_ctl`` or ``mmio``, and sees
       only what is on a channel.
     - These carry no traffic that a drain waits for. An item that a unit
       holds between taking it and raising its level shows only through
       ``a_drain_holds`` after a reset or through a test's own checks.
     -
   * - weakness
     - The doorbell and Abort cover points count by what the test meant,
       and the queued stage of the reset cover point is seen for function 0
       only.
     - The doorbell point judges by the host model's view at the write and
       the Abort point by the target's stage when the Abort is placed. The
       hosts of further functions belong to the tests that make them. The
       tests aimed at these cases check the outcome themselves.
     -
   * - weakness
     - The platform's Verilog views of ``fakeram7_256x256`` and
       ``fakeram7_256x32`` OR the write data into the word, and that of
       ``fakeregfile_128x64`` has one port against two in its Liberty.
     - A gate-level simulation must use our own models of the macros, as
       ``make pnr-gate`` does.
     -

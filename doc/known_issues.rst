Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every failing test and every weakness found by a test, a model, a
proof attempt or by reasoning. A test named here runs in ``make test`` and its
failure does not fail CI while it is listed in dv/tests/known_failures.txt.

Failing tests
-------------

Every test passes.

Features not yet built
----------------------

Every feature of the specification is built.

Targets and checks not yet met or run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - performance targets
     - every target is met on both builds (README, Measured results). The
       20,000-command corrupted run with PRP, SGL and PI on the enterprise
       build (``make corrupt-full``, seeds 1 to 3) completes every command on
       each seed and matches the model on 100.00 % of its corrupted commands
       (3,927, 3,949 and 4,023 of them), over its 99.5 % target. Its earlier
       stalls and misses are given in the verification plan, section
       Protection information model and corrupted runs.
   * - formal proofs
     - ``make formal`` runs in CI, every proof in it passes, and none is
       listed as a known failure. The queue context proof runs at two queues
       of two to four entries with five requesters (``qctx``) and at three
       queues of four entries (``qctx3``), both by k-induction at depth 1 in
       eleven tasks of one group of properties each (Formal proofs, How the
       queue context induction closes). ``qctx3`` has two requesters and
       queue bases below 64 KiB, so more requesters and high base bits are
       proved at two queues only. At three queues with five requesters and
       full bases, two of the eleven tasks were run and closed, the
       requester budget task had not finished after five minutes, and the
       other eight were not run, so that size is not proved.
       The queue context proof assumes that UNRESERVE gives back only a
       reservation no command holds, so the real AER flow is outside it. The
       ``tnv_cpl`` half of "one completion entry per command, never into a
       full CQ" closes by k-induction at depth 4 for one request followed
       from RESERVE and POST to its entry, and shows that an entry is written
       at most once and a request never lost. ``cpl_live`` shows that the
       entry is written within 43 cycles of the request entering its slot
       (k-induction at depth 2), while the function stays live, the queue
       contexts and the host take everything, and the request's own RESERVE
       and POST succeed with interrupts off. MSI-X, its register accesses and
       the other entries' interrupts are free, and the messages that go ahead
       of the entry are counted in the bound. ``cpl_lane`` bounds the wait of
       a ``reserve`` request in its lane at 132 cycles (k-induction at depth
       2), but only with interrupts off for every entry. An entry with
       interrupts on has no bound. While the MSI-X request queue is full its
       slot does not ask for the entry grant, and the entry arbiter can pass
       it over again each time. We found this by reading the RTL, and a cover
       reaches one such pass, but no trace shows an entry held back for ever
       (Formal proofs, What the proofs leave out). A RESERVE that finds its
       CQ full waits for the host to return credit, which is not bounded
       either. The simulator twins check the last step of each bound only.
       The lane twin (``a_lane_turns``) has not been seen to fail. On a copy
       of ``tnv_cpl`` whose lane register waits until every slot is free,
       ``aer_admin_cq2`` and ``random_mix`` did not fail it, and in
       ``aer_admin_cq2``, the run that ``make formal`` makes for it, the lane
       register holds a request for two cycles and no other request is taken
       meanwhile. The tag pool proof (four tags, depth 6) and the
       back-end tag order proof at two and four tags (depth 8) close, and the
       release queue bound of ``tnv_be`` is proved at those sizes only.
       "No host request after enable falls" closes on ``tnv_rst`` with the
       host read and write engines and two functions: bounded at depth 48,
       and by k-induction at depth 4. A reset takes about 44 cycles, so the
       bounded run reaches a window's end only in its last steps, and window
       ends rest mostly on the induction. The last whole run, two runs at a
       time on a shared machine, took 21 minutes and 1,814 CPU seconds, of
       which the MSI-X and lane bounds with their covers and simulator runs
       take 243 (Formal proofs, Results). The longest single run,
       ``cpl_cover`` (238 CPU seconds), was not made shorter.
   * - coverage
     - ``make coverage`` is part of ``make ci``. Its last whole run, in
       ``make ci`` on the present tree (verification plan, Coverage,
       Results), passed, with all 273 runs passing. It reached 99.0 % of
       lines and 97.3 % of branches on the client build, 99.1 % and 97.4 %
       on the enterprise build, and hit all 118 cover bins. It took
       133 CPU-minutes (31.3 of builds and 101.5 of runs), the longest step
       of ``make ci``. The long random runs take a quarter of their commands under
       coverage, but most of the time now goes to directed enterprise tests
       whose length is part of what they check, such as pi_formats (469 CPU
       seconds) and pi_tag_misses (410). The client ``dma`` unit bench, whose
       runs took about 330 CPU seconds each at ``-O0``, is now built at
       ``-O1``. arb_fn32_rr, arb_fn32_wrr, the
       slot tests and admin_beside_io_list keep their full length under
       coverage. The runs that failed under Verilator only in earlier runs
       (sgl_mover_park, unit_be, unit_cmd) passed in it, and so did
       pi_compare_ref.
   * - CI time
     - ``make ci`` with coverage took 36 minutes 49 seconds on 8 cores and
       286 minutes of CPU time, in a run of ``.ci/run`` on a tree that
       differed from the present one only by a ``tnv_arb`` change taken back
       since (verification plan, CI run time). It misses its aim of half an
       hour on 8 cores, and on 2 cores it would need at least 143 minutes of
       its CPU time alone, more than the 120 minutes of CI. No run on 2 cores
       was made. Its CPU time is ``coverage`` 137 minutes, ``test`` 113,
       ``formal`` 32, and ``mutants``, ``lint`` and ``elab`` the rest. Folding the
       per-entry assertions into one assertion per rule cut the instructions
       of ``cq_stall`` on the enterprise build from 80.8 to 65.3 billion
       (58.2 billion without assertions), but side-by-side runs of enterprise
       top-level tests under load showed no change of CPU time beyond their
       noise, while ``fn32_equal`` still took 89 s with assertions against
       52 s without. That cost has not been found. Coverage now runs the long
       random tests at a quarter of their commands and builds the long unit
       benches at ``-O1``. Most of its time now goes to directed enterprise
       tests whose length is part of what they check.
   * - layout
     - ``make pnr`` was run unit by unit through ``pnr-<unit>``, on one to
       three cores of a shared machine with up to three layouts at a time,
       and has not been run as a whole (README, Layout). ``tnv_pi``,
       ``tnv_regs``, ``tnv_fn``, ``tnv_arb``, ``tnv_qctx``, ``tnv_rst``,
       ``tnv_cpl``, ``tnv_dptr`` and ``tnv_cmd`` pass: every net routed, no
       router violation, setup and hold met at WC and BC, and the routed
       netlist proved equal to its RTL (``tnv_arb`` on its RTL before the
       present timing changes). ``tnv_be`` and ``tnv_dma`` do not pass (next
       row). ``make pnr-tnv_cmd`` and ``make pnr-tnv_dma`` were run at full
       size on two cores each. The larger, ``tnv_dma`` (261,497 cells, 145
       macros), needed 5.3 GB at most, and its first run took 40 minutes of
       flow. The client top was not laid out, for lack of machine time. By
       these runs it fits in far less than 24 GiB, so it is meant whole, and
       no unit was laid out at a reduced size. The enterprise top is not
       laid out whole. ``make pnr-gate`` has been run end to end and passes
       (README, Gate-level run).
   * - layout at macro pins
     - the units with macros ended with router violations on M5 and its
       vias beside the macros' pin edges. About a quarter of every macro's
       M4 signal pins lie in the rows of its own wide M4 supply straps,
       0.024 um from the strap end, and can only be reached by a via from
       the M5 track on the pin edge. Where one of the grid's M6 stripe
       pairs crosses the pin edge, such a net must run along that track
       past its neighbours before it can turn up to M6 (README, Layout).
       ``tnv_qctx`` (30 macros), first attempt: 3,966 violations with the
       stock flow, 3,815 when the same placement was routed again with wires
       allowed off the track grid, and 3,877 after a mending pass. Second
       attempt: each macro moved so that its pin edge lies on an M5 track
       (pnr/macro_snap.tcl, kept in the flow), 163 violations on the RTL
       before the present reset and timing changes. ``tnv_cpl`` (27
       macros) had 27 with the snap on the earlier RTL, and 50 with some
       nets unrouted at a placement density of 0.40 in place of 0.55 (kept
       for ``tnv_cpl`` in pnr/config.mk) and five route passes. With five
       passes ``tnv_dptr`` (15 macros) had 84 on its RTL before the present
       timing changes, ``tnv_rst`` (8 macros) 18 and ``tnv_be`` (76 macros)
       2,584. Latest attempt, on the present RTL: with the flow's 64 passes
       (kept) ``make pnr-tnv_rst`` passes, and ``tnv_dptr`` ends with 17
       and ``tnv_cpl`` with 26, all within 0.2 um of an M6 stripe pair at a
       pin edge. Three settings were tried and dropped, each in a run of
       the flow's own steps outside ``make pnr``. An M5 keep-out at the pin
       edges, built like the M6 one, left ``tnv_dptr`` at 17. Half the
       global route capacity on M4 and M5 at the pin edges left ``tnv_cpl``
       at 28, and a second router call on its routed design at 26. An M6
       keep-out at the pin edges (pnr/pin_keepout.tcl, kept) clears them:
       ``make pnr-tnv_qctx``, ``pnr-tnv_rst``, ``pnr-tnv_cpl`` and
       ``pnr-tnv_dptr`` pass with no violation. ``tnv_be`` (76 macros) has not
       passed with both settings. Its passes stay between 6,000 and
       10,000 violations, nearly all M4 spacing to the macros at their pin
       edges, of the kind that the router's closing step cleared on the
       other units. ``make pnr-tnv_be`` was stopped after
       11 of its 64 passes, at 6,648, and once more after 13 passes, at
       6,727, with a utilization of 30 % in place of 40 % (global route
       overflow on 66 gcell edges in place of 419, not kept), for lack of
       machine time. The placement of the second run was then routed
       again with the flow's detailed route step alone, outside ``make
       pnr``, stopping after 20 passes so that the closing step would run
       in time. It left 5 violations on M4 and one net unrouted (best
       figure). The closing step thus clears nearly all of them here too,
       once it runs. A full ``make pnr-tnv_be`` with 64 passes and the
       lower utilization, which is not in pnr/config.mk, is the next step.
       The keep-out takes M6 stripe pieces off every macro pin edge. Only
       connectivity was checked (check_power_grid on the routed
       ``tnv_dptr``), and no IR drop analysis has been run on any layout.

       ``tnv_cmd`` (64 macros, ``make pnr-tnv_cmd``), first attempt with
       five passes: 1,306 violations and some nets unrouted. Of the
       violations, 87 % lie within 3 um of a macro pin edge, most of them
       on M5 and V4. Second attempt with the flow's 64 passes: the router
       ended by itself after seven rounds with 31 violations, 29 on M5 and
       one each on V5 and V6, all at the pin edges of the
       ``fakeregfile_128x64`` macros, and every net routed.
       Extraction then refuses the layout, because two nets touch the metal
       of another, so there are no sign-off timing or size figures. The
       routed netlist is proved equal to its RTL. After global route the
       flow's estimate gave 64.4 ps of setup slack at WC and 23.5 ps of
       hold slack at BC. Most of these macros are placed with their pin
       edge 2 to 4 um from the next macro. A run with the macro halo
       widened to 6 um across (MACRO_PLACE_HALO), which leaves at least
       6 um at every pin edge, ended with 85 violations, all but one at the
       pin edges, so wider channels alone do not clear them. Third attempt,
       with the 64 passes and the M6 supply stripes kept off the macro pin
       edges (pnr/pin_keepout.tcl): no violation and every net routed, with
       setup and hold met at WC and BC and the routed netlist proved equal
       to its RTL, so ``tnv_cmd`` passes (README, Layout).

       ``tnv_dma`` (145 macros, ``make pnr-tnv_dma``), first attempt with
       five passes: 4,258 violations (best figure) and some nets unrouted,
       86 % of them within 3 um of a macro pin edge, most on M5 and V4.
       Second attempt with 64 passes: the run was stopped after 16 rounds
       (51 minutes of routing) at 14,962 violations. The count had been
       16,275 after the seventh round and had risen as high as 18,213 in
       between. A third attempt, with the M6 keep-out, was killed in its
       fourth round of routing when the machine ran out of memory. A rerun
       of it on four cores was stopped after 16 rounds at 13,600 to 16,200
       violations, with no sign of closing. In both runs with 64 passes
       nearly all of them lie within 3 um of a macro pin edge, and most are
       M4 spacing between the pins' wires and fixed shapes (13,549 of
       16,456 after the eleventh round of the rerun).
   * - timing
     - see the Synthesis section of the README, whose figures were all
       measured by ``make synth`` on the RTL as it stands. Every unit and top
       meets 3000 ps by the layout estimate. By ideal-clock timing three miss,
       so ``make synth`` fails: ``tnv_cmd`` by 39.9 ps (from the read pointer
       of the fetch table's entry order FIFO ``u_fetch.u_order.rd_ptr`` into
       the entries' ``ent_need`` bits, 41 cells deep), the client top by
       60.8 ps (inside ``tnv_cmd``, from ``u_fetch.ent_consumed`` into
       ``u_out.u_front.item_wait_q``, 49 cells deep, the path it missed by
       40.5 ps before) and the enterprise top by 101.0 ps (inside
       ``tnv_qctx``, from the CQ context RAM's read register
       ``u_cq_ram.g_macro.read_q`` into stage three's ``s3_cq``, 51 cells
       deep, a path that ``tnv_qctx`` alone meets with 44.5 ps). Inside the
       enterprise top level one of the ``tnv_arb`` pick misses too, by
       41.9 ps (from ``sq_parked`` into ``l1_marked``). The ``tnv_cmd`` miss
       stays after eight synthesis runs (below), with 29.3 ps as its best
       figure, and the ``tnv_arb`` miss after three attempts, with these
       41.9 ps as its best figure inside the enterprise top. The
       ``tnv_qctx`` path inside the enterprise top has had no attempt of its
       own.

       Inside the tops the slack of one path differs from that of the same
       path in its unit alone by 200 to 650 ps, and their worst path has
       been in a different unit in nearly every run. On the RTL before the
       changes below, the client top missed by 196.0 ps (inside
       ``tnv_arb``, from ``sq_valid`` into level one's ``l1_fn``, 49 cells
       deep) and the enterprise top by 219.3 ps (inside ``tnv_rst``, from a
       function's state ``st`` into the done report register ``done_q``,
       45 cells deep), a path that ``tnv_rst`` alone met with 362.2 ps.
       A third attempt at the ``tnv_arb`` path found each group winner of
       level one in two register stages, a quarter of the group and then the
       group, with picks three cycles apart. ``make synth-tnv_arb`` then met
       with 204.9 ps and no path into level one among its 200 worst
       endpoints, and the tops missed by 200.0 ps (client, inside
       ``tnv_cmd``) and 285.9 ps (enterprise, on the ``tnv_rst`` path above)
       with no ``tnv_arb`` path among their 200 worst. It was taken back,
       because under Verilator (``make coverage``) ``unit_arb_enterprise``
       then saw the three functions of its turn test fetch 31, 31 and 28
       times, where its check allows a spread of 2, and
       ``slot_sgl_chase_enterprise`` reached 20,460 cycles against its bound
       of 20,000 (19,493 before the change). The level-one path of
       ``tnv_arb`` therefore stays as it was, after three attempts.
       ``tnv_rst`` now selects the kind of its done report
       and its FLR check by the one-hot grant of the report arbiter instead
       of by the grant's encoded number, and none of its paths is among the
       enterprise top's 200 worst endpoints since. An experiment that synthesized
       the enterprise top with its units kept as separate modules (not part
       of ``make synth``) moved its worst paths into ``tnv_arb``,
       ``tnv_dptr`` and ``tnv_dma`` (172.5 ps short), so the flat synthesis
       stays.

       The earlier history of these paths is as follows. ``tnv_arb``
       (211.4 ps short after the per-function FETCH count) met with 12.4 ps
       once a refetch waited in a register before the pick sees it. Inside
       the tops it then missed by 116.4 ps (client, from the pick's
       ``l1_upper`` into ``tag_free``) and 105.7 ps (enterprise, from
       ``sq_prio`` into the pick's ``l1_fn_lower``). In a first attempt the
       counts take a pick in the cycle after it, the WRR ranks come from
       flops, level one narrows each group of 32 by key digits and sees the
       tag flags through flops, and level two compares the group keys
       pairwise ahead. ``tnv_arb`` then met alone with 115.4 ps and inside
       the client top with 132.8 ps, but inside the enterprise top it missed
       by 65.8 ps. A second attempt narrowed level one in two digits instead
       of three and missed by 95.3 ps inside the enterprise top, so it was
       taken back. Later ``tnv_cmd``, ``tnv_dptr`` and ``tnv_dma`` changes
       took the single-stage level one to 31.0 ps and 246.9 ps short inside
       the client and enterprise tops, which the two-stage level one above
       has removed.
       ``tnv_cmd`` missed by 1.3 ps, from the ``refetch_ready`` input into
       the refetch pick's base register. That path is gone, since refetch
       requests now wait in a two-place buffer whose room comes from
       registers and a pick's address is added a cycle before it can leave.
       The first run with that change was 29.3 ps short on other paths, and
       five more runs followed, each mending paths that an earlier run had
       shown short: the fetch table forms an entry's SQ base a cycle after
       the open in two parts, the grant lists take a pick off their counts a
       cycle later and link a tag appended behind a picked one like any
       other, output counts take a push a cycle late, the late buffer keeps
       the CONSUME issued with an item as a bit of its own, the decode stage
       adds the last LBA in two parts, the admin executor writes the event
       configuration a cycle after its check, and the event pick selects by
       its one-hot grant. Those runs missed by 68.4, 32.1, 119.1, 124.9 and
       39.9 ps. A seventh also marked a deleting SQ from the Delete's own
       checks and missed by 95.7 ps on another path, so that change was
       taken back, and the RTL as it stands misses by 39.9 ps again. Every
       run met the layout estimate, which synthesis optimizes against, with
       less than 40 ps to spare, and the paths that the ideal-clock report
       shows short pass through nets of high fan-out, whose buffers
       synthesis leaves to layout.
       ``tnv_dma`` and ``tnv_dptr`` missed by 236.4 ps and 158.9 ps after
       the round-robin arbiter was rewritten, on paths that do not pass
       through it, and now meet. ``tnv_dma`` (101.5 ps) keeps the read
       engine's order head in a register in front of the order FIFO and
       loads the AR register from a one-hot select of the granted source.
       ``tnv_dptr`` (185.6 ps) decodes a new and a deferred transfer side by
       side at the walk start, takes the deferred one's fields from flops
       beside the store's RAM, picks the page count among three by the carry
       out of the page offset, and forms the bytes left after a PRP page
       beside its compare. ``tnv_be`` (708 ps short before) meets with
       12.9 ps: its sequence message input, tag table writes, queue inputs
       and transfer level are registered, and each tag writes its own state
       from its own check of ``be_rsp``, so the 1,024-way select is off the
       write path. ``tnv_cpl`` (67 ps short) meets with 48.7 ps after the
       per-vector coalescing table and a register in front of the MSI-X
       request queue. ``tnv_cmd`` (348 ps short) checks against registered
       copies of the function ranges, its last stage takes its lookups from
       predecoded flops and sends the tag table entry through a register,
       the refetch base is registered, the late completion buffer's wait
       counts select between sums formed from registers, and the round-robin
       arbiter forms, at each position, the OR of the requests below it in
       log2 of its width levels and loads its mask from that OR, where it
       used to subtract twice across the request vector (its grants and mask
       are the same as before). ``tnv_dptr`` adds a descriptor read's
       entries to the page offset only, and a read that ends at its page's
       end raises the walk's page number a cycle later. The client top's
       earlier miss of 215 ps (the read engine's ID register into the write
       address of its reorder buffer) and the enterprise top's of 601 ps
       (``tnv_cmd``'s decode register into the tag table) are gone.
   * - RAM macros
     - the platform's Verilog views of ``fakeram7_256x256`` and
       ``fakeram7_256x32`` OR the write data into the stored word, and its
       view of ``fakeregfile_128x64`` has one port against the two of its
       Liberty. A gate-level simulation must therefore use our models of
       the macros, as ``make pnr-gate`` does.
   * - mutants
     - the table holds 31 rows, one more than the 30 planned, because the
       rows of ``tnv_fn`` were drawn three instead of two. M19 survives and
       is accepted (below).

Weaknesses
----------

- The coalescing state RAM of ``tnv_cpl_coal`` is not cleared after reset.
  Started from unknown values in four-state simulation, msix_change_pending
  and coal_basic fail ``a_one_writer`` and ``a_raise_reads_state``, and from
  a random start state, as ``make test`` runs them, they pass. Whether the
  state of a vector that was never written can start a scan write or an
  interrupt before its first write has not been checked.
- A deliberate fault in the decrement of ``tnv_cmd_fn_count`` (applied to
  a copy of the RTL) is caught by ``unit_cmd`` but not by
  ``unit_cmd_enterprise``, so the enterprise variant of that bench does not
  reach the count's decrement rule on its own.
- No top-level test shows the rule that no SQE of an SQ is taken while its
  rewind's result is outstanding. The rule matters when a fused Compare ends
  a fetch read, its rewind is sent, and a later read of the SQ was already
  in flight. The rewind then fails, and the Compare is linked to the first
  SQE of that read when the result arrives. A Write decoded before the
  result would find no partner and complete with Missing Fused Command,
  leaving the Compare behind. The rewind's notice waits until the later
  fetch's result is back, and from that cycle the rewind reaches its result
  about 9 cycles later, while the Write needs about 10 even when the host
  returns the SQE read at once, so the Write always finds the link set.
  rewind_partner_race drives that case (75 of its 180 rounds end with a
  failed rewind, counted by a probe in a copy of the testbench), with
  doorbells of three other SQs and completions of the first read sent to
  the queue context beside the rewind, and with a failed slot ahead of the
  Compare whose second read shares the channel of the rewind's notice. The
  queue context never delayed a failed rewind (5 cycles from its issue to
  its result each time). The second read did delay the notice, and its SQE
  was then decoded while the rewind was out, but the Write still came at
  least one cycle after the result. An SQE other than the partner taken in
  that window changes nothing at the ports. With the rule taken
  out (``make planted``, row P3) rewind_partner_race, rewind_refetch_race,
  rewind_hold and rewind_fetch_whole pass, so the rule is shown by the
  ``tnv_cmd`` unit testbench only. It would become visible at the ports if
  the rewind's way to the queue context grew by two cycles.
- flr_reset_end cannot tell an FLR_REQUEST taken in the cycle the controller
  reset reports its end from one taken just after, because the reset's
  CSTS.RDY clear then falls inside the FLR's SLVERR window and the FLR runs
  again from step 1. It can only be seen inside ``tnv_rst``.
- The example of the specification's Controller reset section, CSTS.RDY
  clearing about 20 cycles after FLUSH_DONE plus one cycle per queue, leaves
  out the walk over the function's tags at FLUSH_DONE (up to ``num_tags``
  cycles, section Function resets). For an idle function with only its admin
  queues, flr_reset_end reads CSTS.RDY at 0 about 414 cycles after FLUSH_DONE
  on the client build and about 1,180 on the enterprise build.
- A Read or Compare with PI that also meets a host read error (a PRP list or
  SGL descriptor read) may end with either status in the top-level model,
  because the specification gives their order only for Writes.
- The random and corrupted PI runs read media only with the tags that valid
  commands write (application tag 5A00h plus the NSID, type 2 reference tags
  of the LBA plus 0100_0000h), so a type 2 block written under one ILBRT and
  read through a different but consistent ILBRT is covered only by
  ``pi_type2_type3``.
- A Read or Compare of a separate format with PI reads the metadata region
  twice, once for ``tnv_pi`` with the data segments and once for the
  metadata segments, and a bit bucket data segment of such a format reads
  its blocks to check them. Found by reasoning, and no rate test reads
  separate metadata.
- A plain segment that follows a protected one in the buffer-to-host mover
  waits until ``tnv_pi`` has passed the protected segment's last host beat,
  so the buffer's read data stalls for the unit's latency at every such
  change. Found by reasoning, not measured.
- The burst buffer of the host write engine keeps the buffer-to-host
  mover's order, so a burst that the data buffer feeds slowly lets entries
  and messages pass but still holds every later data burst, other Reads'
  included. Each burst also waits for its last beat before its AW, which
  costs a Read about one burst of latency. Found by reasoning, not measured
  beyond the rate tests.
- A Write stay that parks in the middle of a buffer burst pads the rest of
  the burst with empty strobes, so walks that interleave often within one
  4 KiB page cost buffer write bandwidth. No rate test interleaves PI walks.
- A protected Write whose walk ends with an error before its region is full
  closes the region, waits for its metadata writes and then sends an empty
  region to carry its status, which adds the metadata writes' time to the
  transfer's end. Only failing Writes take this path, and no test measures
  its time.
- ``corrupt_pi_list_error`` reaches a PRP list only when its 14 blocks do not
  fit in PRP1's page and the next, that is with PRP1 more than 800 bytes
  (512 + 16) or 912 bytes (512 + 8) into its page. With ``+offset=0`` or
  ``+offset=64`` PRP2 is a data pointer and the protected Read of NSID 15,
  which the test expects to fail, completes with success.
- An FN_CONFIG taken while a function's enable sequence runs (CC.EN 1,
  CSTS.RDY 0) is allowed by the specification and applied, but the admin CQ
  being created keeps the vector of the ``vec_base`` read when the sequence
  started. No test sends one at that moment.
- Turning interrupt coalescing on for a function makes its interrupt
  requests wait for the fill of its vectors' enables, and the requests of
  other functions queued behind them wait too, up to 577 cycles in the
  enterprise build. No test measures that wait. The enables of a function
  are filled again only when its setting changes or it goes live, which
  relies on FN_CONFIG never changing the vectors of a ready function.
  ``tnv_be`` drops such an FN_CONFIG, and a simulation assertion of
  ``tnv_cpl_coal`` checks the enable of every vector of a live function
  that waits for no fill against the function's setting.
- No top-level test sends an FN_CONFIG whose ranges overlap another
  function's. The overlap fault is shown by the ``tnv_fn`` testbench only.
- The Murphi model of the context pipeline has one CQ, because a second CQ
  did not finish. A CQ number changed by a CreateSq ahead is checked only by
  directed cases in the ``tnv_qctx`` testbench. The model takes about 220 s on
  8 cores and may pass five minutes on a smaller machine. On a machine shared
  with other jobs (load average above 70 on 8 cores) ``make model`` stopped
  both ``qctx_pipe`` and ``queue_proto`` at five minutes, ``queue_proto``
  early in its liveness check, so ``make model`` failed there. The latest
  ``make model`` run, on two threads at a load near 20 on 8 cores, finished
  both and found no error (``qctx_pipe`` 208 s, ``queue_proto`` 175 s with
  its liveness check).
- The Murphi model of the queue protocol is too small to reach the DR-1 case
  (SQHD given as the fetch head). The top-level tests cover DR-1.
- In the enterprise build one function's looping SGLs can hold all 8 of its
  walks, four chasing and four waiting, so its own PRP commands wait until
  the loops end. The specification's caps promise no more, so sgl_loop_walks
  and sgl_mover_park, whose queues share one function, run on the client
  build only.
- The ``tnv_cpl`` proof assumes that no completion request of a tag comes
  in the cycle in which the tag's entry is written. Since ``tnv_cmd`` sends
  the entry through a register, a completion that ``tnv_cmd`` makes in its
  last stage can reach ``tnv_cpl`` in that cycle, and ``tnv_cpl`` then reads
  the entry from the write. The proof does not cover that case, and whether
  a top-level test reaches it was not checked. Found by reasoning.
- Several timing changes (in ``tnv_cmd``, ``tnv_cpl``, ``tnv_dma``,
  ``tnv_dptr`` and ``tnv_qctx``) keep the behaviour and have no test of their own. The
  synthesis figures and the unchanged unit and top-level tests are their only
  evidence. The wait of ``tnv_cmd``'s admin executor after a change of the
  function map has a case of its own (range_after_config in
  unit_cmd_enterprise). The page split of ``tnv_dptr``'s read address, the
  predecoded selects of ``tnv_cmd``'s last stage and its refetch base
  register are compared by assertions with the logic they replace, in every
  run that reaches them. So are ``tnv_dptr``'s walk start decode, page count
  and deferred fields and its stage B rest after a PRP page, the order head
  of ``tnv_dma``'s read engine (against a plain FIFO), and in ``tnv_cmd`` the
  SQ base, the grant lists' counts and pick order, the output counts, the
  late buffer's wait counts, the last LBA, the event configuration and the
  event pick. Three of these changes move cycles at a
  port and have only the existing tests: ``tnv_cmd`` offers a refetch at
  most every other cycle and can hold two requests on the refetch channel,
  a gated piece of ``tnv_dma``'s read engine that arrives as the order head
  leaves drains a cycle later, and its AR register takes a gated piece's
  fields behind a low valid.
- Two functions that each fill their 8 walks and their 8 entries of
  ``tnv_dptr``'s deferred store, with looping SGLs for example, take every
  walk and the whole store in the enterprise build. A transfer of a third
  function then finds no walk and no entry, holds ``xfer_ready`` low, and the
  transfers behind it on the channel wait with it until one of those walks
  ends. One such function alone leaves 8 walks and 8 entries to the others.
- slot_sgl_chase passes with its slowest command of functions 15 and 26 at
  18,020 cycles against the bound of 20,000 (``make test``), because those
  functions share the 8 walks that function 7's loops leave.
- Chase tokens go round the waiting walks of a function, so chasing walks
  with the same work all end at about the same time, each as late as the
  last. On the client build 12 walks that chain 64 one-block segments with a
  400-cycle host end together about 80,000 cycles after they start, against
  about 26,000 for one such walk alone, and no command completes in
  between. sgl_mover_park therefore allows 120,000 cycles without a
  completion instead of 60,000. Handing tokens to the oldest waiting walk
  would spread the completions, and was not tried.
- Two functions that chase with 2 tokens each keep them, so a third
  function's chasing walks wait until one of those chases ends, which for a
  looping SGL is at the 64-segment limit.
- The two rules that the queue protocol model found (no SQE of an SQ is taken
  while its REWIND result is outstanding, and no completion of a deleting
  SQ's command goes out before its CONSUME) are enforced in ``tnv_cmd``.
  With the CONSUME rule taken out (``make planted``, row P4) delete_consume
  and delete_refetch fail. The REWIND rule is not seen at the ports (above).
  The ``queue_delete`` model runs both rules as ``tnv_cmd`` builds them
  (verification plan, Queue protocol models).
- An FLR_REQUEST that meets a controller reset's done report at its grant
  turns the reset into the FLR. Undoing that (``make planted``, row P6) sends
  a Disable report two cycles after the FLR_REQUEST, when every BAR0 access
  of the function already gets SLVERR, and the FLR then resets the registers
  anyway, so no difference shows at the ports and flr_reset_end passes. Only
  the ``tnv_rst`` unit testbench (flr_at_done) catches it.
- A command run by a mover completes without waiting for the CONSUME over
  its slot. When it is a deleting SQ's last command, the Delete I/O SQ can
  complete with that CONSUME still in ``tnv_cmd``, which then reaches a
  deleted or newly created SQ. The ``queue_delete`` model finds this in
  eight steps when it lets the movers run that fast (verification plan,
  Queue protocol models). The RTL relies on the CONSUME leaving ``tnv_cmd``
  a few cycles after the take, long before any back-end completion.
  delete_last_before_consume aims at the window with a Flush that the back
  end ends one cycle after its COMMAND and a Delete rung over 32 cycle
  offsets around it, and in its run on the client build (seed 1) the Flush's
  entry came at closest two cycles before the Delete's, with no CONSUME
  late. No port stimulus was found that holds a CONSUME back longer.
- The ``queue_delete`` model never leaves a Compare alone after its REWIND,
  so the late buffer pushing out its oldest completion is not reached there
  either. Its late and front buffers hold one completion each, against 8 and
  2 in the RTL.
- ``tnv_cmd`` holds the completions of deleting SQs in a buffer of 8, and
  sends an SQE back to be read again when it is full (``tnv_cmd`` in Unit
  interfaces). Each SQE sent back costs a host read, and while a refetch is
  slow the same SQEs can be sent back several times. No test measures this.
  A Compare left alone by its REWIND on a deleting SQ still takes the late
  buffer only, and when it is full the oldest completion there leaves
  without waiting for its CONSUME. A deleting SQ's fused command whose
  partner is read back from the command table waits for the late buffer and
  is not sent back. No test reaches either case. Up to 4 fused commands can
  wait for a refetched partner, and a fifth completes with Missing Fused
  Command.
- delete_refetch checks the SQHD only of the entries written after the
  Delete's SQE returned. A Compare at the tail that completes with Missing
  Fused Command before the Delete arrives is not of a deleting SQ, and the
  specification lets its SQHD stay short of its slot.
- ``tnv_cmd`` reads no SQE of a stopped function again, and relies on
  ``tnv_arb`` taking the refetches it asked for before the stop.
- MSI-X table accesses in ``tnv_cpl`` wait out the table clearing sweep
  after reset (65 cycles in the client build, 544 in the enterprise build).
- A function's AER completions pass ``tnv_cpl`` one at a time, so a second
  one of the same function waits in ``tnv_cmd`` while the first waits for
  room in the admin CQ. aer_full_fns (enterprise build) fills the admin CQs
  of seven functions with AER completions at once. A lane takes the end of
  its slot a cycle late, and the wake by a credit result in that very cycle
  is not aimed at by any test.
- shutdown_in_enable cannot see from the ports the cycle in which CSTS.RDY
  is set while an SHN write waits for the function's enable, because the
  slave takes no access until that write is answered. It bounds SHUTDOWN
  from the first CSTS read that returns RDY 1, which comes 17 cycles after
  the enabling write, while a round without the SHN write sees RDY set 13
  to 16 cycles after it. SHUTDOWN comes 7 cycles after that read on both
  builds, so 8 to 11 cycles after the RDY cycle if the enable takes as long
  as it does alone.
- The EVENT_ACK of an AER completion can go out while the completion still
  waits for room in a full admin CQ. In aer_full_fns (seed 1) 20 EVENT_ACKs
  had gone out while only 13 of the AER completions had room in the held
  admin CQs, one more than those written in each of the seven functions.
  When a controller reset then discards such a completion (function 14 in
  that test), firmware has had its EVENT_ACK although the host never sees
  the entry. The specification says both that EVENT_ACK is sent as the AER
  completes and that it carries the DW0 of the completion just written, so
  the test counts the EVENT_ACKs only after every completion is written and
  allows one for the discarded completion.
- Parked Delete I/O SQ commands are released after a reset of their function
  by a sweep of its I/O queue range, one SQ a cycle, so the reset waits up to
  ``io_q_count`` cycles more (64 with the default range). A Delete that parks
  after the reset and before CSTS.RDY rises again ends as aborted whatever
  its SQ does. No top-level test deletes an SQ with commands in flight during
  a reset of its function.
- The enterprise variant of the ``tnv_cmd`` testbench drives the admin
  executor alone, so the random initial state that the test runner gives
  ``tnv_cmd`` does not reach it there.
- Every segment is its own buffer region in ``tnv_dma``, so a buffer beat
  shared by two segments (a segment boundary that is not 64-byte aligned) is
  written or read twice, once for each. The channel to a mover parks a walk
  whenever it has no segment ready, even for one cycle, so walks switch more
  often than they need to.
- The buffer-to-host mover starts a walk's next transfer only after the last
  beat of the walk's previous transfer has left its aligner.
- The buffer-to-host mover keeps a protected transfer open into the next
  segment only when that segment is the walk's own and already waits at the
  intake, and only from a block whose metadata starts a beat. When walks
  interleave, a block that a page boundary splits is then often read and
  checked twice. No rate test interleaves protected Reads.
- The guard store of the host-to-buffer mover keeps 64 words of eight
  guards for each of the 16 walks, which fits the 512 blocks of 512 bytes
  that MDTS allows, in 16 ``fakeregfile_128x64`` tiles. A longer transfer
  would overwrite a walk's first guards, which only a simulation assertion
  (``a_block_in_range``) reports. A Write whose walk ends with an error
  before its metadata leaves its guards unchecked, since its status is the
  walk error anyway.
- Mutant M19 (``tnv_dma_h2b``, the aligner input valid while the order queue
  is empty) survives and is accepted: the item then offered has no byte, no
  segment start and no flush, so the aligner's state does not change.
- ``tnv_qctx`` trusts its requesters:
  a POST without a reservation, or a REWIND after its slot's POST, is caught
  only by simulation assertions.
- In ``tnv_be`` a Compare that gets DONE without a GRANT fails its fused Write
  even when the DONE status is success. A half of a fused pair that is still
  in the output register answers a kill with ``KillUnknown``, so it is marked
  only on a later try once sent, and a fused half without data may by then be
  ``KillLate``. The walk after FLUSH_DONE takes ``num_tags`` cycles (1,024 in
  the enterprise build) whatever the number of tags held, and two FLUSH_DONEs
  during one walk restart it.
- ``tnv_arb`` picks nothing in a cycle in which any function's CC.EN,
  CSTS.RDY, CC.SHN, CC.AMS, ``fn_quiesce`` or ``ctrl_reset`` changes, and its
  pick sees the tag credits of the cycle before, so a FETCH limit can fall
  short of the free tags by those returned in the last cycle. A pair fetch
  split at the wrap sends its first read a cycle late.
- ``tnv_arb`` also picks nothing in the cycle after ``fn_map`` changes, and
  takes Set Features weights and bursts a cycle late. A function's tag counts
  see a returned credit two cycles after ``tag_return``, and its admin reserve
  is held back for that time, so quotas and the pool can leave a few tags
  unused for two cycles. When a function reaches its quota, its SQs can still
  win level one of their group of 32 for up to three cycles, and the other SQs
  of that group are not picked meanwhile.
- Level one of the ``tnv_arb`` pick sees the tag flags, the shared pool's
  included, a cycle late, which keeps their fan-out off the tree. When the
  pool runs short, a group whose winner no longer has its tags is passed over
  for one more cycle, even where another of its SQs could take the tags left.
  When tags come back, an SQ that waited for them is picked a cycle later
  than before. A Fetch result that arrives in the cycle in which the read
  before it leaves for ``tnv_dma`` goes out a cycle later, through the queue
  of results, since only an empty output register takes a result directly.
- ``tnv_cmd`` returns a freed tag's credit one cycle later than before, since
  the tag's function is read from a table of its own (eight
  ``fakeregfile_128x64`` macros in the enterprise build, each 6 bits used of
  64).
- The share test of the ``tnv_arb`` enterprise testbench keeps the tag pool
  full, so every fetch takes its whole size. With tags short, fetches shrink
  and the shares move away from the weights, which no test measures.
- Interrupt coalescing keeps its counts, with the function that raised
  them, in two copies of a 21-bit state RAM (17 bits in the client build),
  one read by the entries and one by the scan. On the ASAP7 macros they use
  21 of every 64 bits and take 10 of the 27 macro tiles that
  ``make synth-tnv_cpl`` gives the unit. Packing four vectors into a word
  needs a write mask in the RAM wrapper. Its scan compares 8-bit tick numbers, so a vector
  that the scan could not visit for 256 ticks (25.6 ms) would wait another
  256. The scan's forwarding of a state write from the cycle before is not
  reached by the ``tnv_cpl_coal`` testbench, whose requests stay clear of the
  passes after each tick. Its testbench drives the function map with 17
  vectors a function, so other layouts of FN_CONFIG reach coalescing only
  through the top-level tests.
- An Abort whose target is killed before it reaches ``tnv_be`` answers only
  once the target's CQE is posted. While ``be_req`` is held, or the target's
  CQ is full, the admin executor waits and runs no other admin command.
  abort_before_be holds ``be_req`` this way, and abort_full_cq does so with
  the target holding the last free entry of its CQ, on an I/O CQ and on the
  admin CQ. The specification does not say whether a message already
  presented on a held ``be_req`` counts as queued ahead of the target, so
  both tests also accept an Abort that completes while ``be_req`` is held,
  provided its target was never sent and its entry came first. In
  abort_full_cq (seeds 1 to 4) neither completes until ``be_req`` is
  released.
  A Delete I/O SQ that meets a command still queued for ``be_req`` kills it
  through the same kept kill, which only ``unit_rst`` and ``unit_be`` reach.
- With AB 7 (bursts of 128) ``arb_fn32_rr`` never sees more than 8 SQEs in
  a row from one SQ of a function, so a burst above 8 is not carried on to
  the same SQ in later rounds as the ``tnv_arb`` unit interface describes.
  The specification bounds a burst only from above, and the test checks
  only that bound.
- The specification leaves the order of functions at fetch free, so the
  function shares of ``arb_fn32_rr`` and ``arb_fn32_wrr`` are judged against
  the ``tnv_arb`` rule of the unit interfaces. Both hold few tags at the
  back end (at most 127 and 32 of 1,024), so no test measures shares while
  fetches are cut short by tags or quotas.
- AERL 3 lets one function have at most four AER completions waiting for
  room, so ``slot_aer_park`` needs two functions to hold more than four.
- In the unequal layout of ``fn32_unequal`` function 23 owns a single queue,
  which is in use, so its probe has no Create I/O CQ with the vector past
  its range. The Interrupt Vector Configuration probe covers that vector.
- The drain assertion ``a_drain_exact`` counts the channels that carry
  commands, transfers, completions and queue operations, and the host and
  buffer transactions. It does not count the event channels (``reg_event``,
  ``fw_event``, ``event_ack``), ``kill_req``, ``kill_tag``, ``tag_return``,
  ``msix_ctl`` or ``mmio``, which carry no traffic that a drain waits for,
  and it names the function of a buffer transaction by the granted region
  that holds its address. It sees only what is on a channel, so an item
  that a unit holds between taking it and raising its level shows only
  through ``a_drain_holds`` after a reset or through a test's own checks
  (``shutdown_traffic`` found such a cycle in ``tnv_cpl``, now fixed).

- The doorbell cover point judges each doorbell by the host model's own view
  of its queues when the write is issued, and the Abort cover point takes
  the stage of the target when the Abort is placed in its SQ. A doorbell in
  the window that the interface specification leaves to timing, or a target
  that moves on before the Abort is executed, is therefore counted by what
  the test meant, not by what the block did. The tests that aim at these
  cases check the block's outcome themselves.
- The queued stage of the reset cover point is seen for function 0 only,
  because the hosts of further functions belong to the tests that make them.

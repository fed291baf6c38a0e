Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every failing test and every weakness found by a test, a model, a
proof attempt or by reasoning. A test named here runs in ``make test`` and its
failure does not fail CI while it is listed in dv/tests/known_failures.txt.

Failing tests
-------------

No test of ``make test`` is listed as a known failure
(dv/tests/known_failures.txt holds only its header).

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
     - ``make formal`` runs in CI and passes with no known failure. The
       ``tnv_cpl`` half of "one completion entry per command, never into a
       full CQ" closes by k-induction at depth 4 for one request followed
       from RESERVE and POST to its entry, and shows that an entry is written
       at most once and a request never lost, not that the entry is written
       at all. The queue context proof, which also gives the queue context
       half, runs at two queues of two to four entries (k-induction at depth
       5). At three queues it takes about ten minutes and runs only with
       ``FORMAL_FULL``, so a queue number compare that drops a bit is not
       looked for in CI. The tag pool proof (four tags, depth 6) and the
       back-end tag order proof at two and four tags (depth 8) close, and the
       release queue bound of ``tnv_be`` is proved at those sizes only.
       "No host request after enable falls" closes on ``tnv_rst`` with the
       host read and write engines and two functions: bounded at depth 48,
       and by k-induction at depth 4. A reset takes about 44 cycles, so the
       bounded run reaches a window's end only in its last steps, and window
       ends rest mostly on the induction. The queue context proof assumes
       that UNRESERVE gives back only a reservation no command holds, so the
       real AER flow is outside it. With one run at a time
       (``FORMAL_JOBS=1 make formal``) the whole run took 14 minutes, and
       with four at a time on eight cores it should take about four, which
       was not measured. Times and depths of each run are in the Results of
       Formal proofs.
   * - coverage
     - ``make coverage`` is not in CI. Its last whole run gave 98.8 % of
       lines (2,932 of 2,968) and 97.8 % of branches (2,139 of 2,186) over
       the 229 runs of ``make test``, with no exclusion, and took about 25
       minutes on 8 cores. That run failed, because 15 runs failed under
       Verilator only. Each of the 15 has since passed under Verilator on
       its own, with the RTL and testbench changes described under Coverage
       in the verification document, but the whole target has not been run
       again, so whether it passes now is not known. Those changes were also
       run under Verilator with every test whose testbench lines they touch
       (delete_consume, err_sqe_fetch, cq2_two_prio, sgl_admin_beside,
       sgl_loop_walks and perf_write_128k).
   * - layout
     - ``make pnr`` has been run unit by unit through ``pnr-<unit>``, on
       the RTL of commit 990afac, one unit at a time on four cores (README,
       Layout). ``tnv_regs`` and ``tnv_fn`` pass: every net routed, no
       router violation, setup and hold met at WC and BC, and the routed
       netlist proved equal to its RTL. ``tnv_qctx`` ends with 163 router
       violations and ``tnv_pi`` misses hold (both below), and their routed
       netlists were also proved equal to their RTL. ``tnv_cpl`` (27
       macros) ends with 27 router violations, at places the router reports
       as holding more nets than tracks, so it has no timing figures, and its
       equivalence check had not finished when this was written. ``tnv_rst``,
       ``tnv_dptr``, ``tnv_be``, ``tnv_cmd``, ``tnv_arb``,
       ``tnv_dma`` and the client top have not been laid out with the
       present flow settings, for lack of machine time, so ``make pnr`` as a
       whole has not passed or been run end to end. No unit was laid out at
       a reduced size, and the enterprise top is not laid out whole. The
       gate-level runs of the client top from X pass (README, Gate-level
       run).
   * - layout hold at ports
     - ``tnv_pi`` misses hold at its inputs after two attempts. With port
       delays from the ideal clock it missed by 266.9 ps at WC and 160.2 ps
       at BC. With the port clock following the unit's own tree it missed by
       143.1 ps at WC and 125.1 ps at BC, and that change also took
       ``tnv_fn`` from a pass to a 95.1 ps hold miss at BC, so it was
       dropped. In both runs hold repair stopped at its buffer limit (14,006
       and 14,045 buffers, for 8,062 port bits). The ideal-clock ports are
       the cause: the unit's clock tree is about 345 ps deep at WC on a die
       floorplanned at 9 % utilization for its pins, and every input must be
       padded by that much. Pins on M6 and M7 as well would allow a smaller
       die and a shallower tree, which has not been tried.
   * - layout at macro pins
     - the router cannot end a wire inside a macro's M4 signal pin without a
       corner, end-of-line or wide-metal spacing violation against the
       macro's own supply strap 0.048 um away. ``tnv_qctx`` (30 macros) left
       3,966 violations with the stock flow. Routing the same placement again
       with wires allowed off the track grid left 3,815, and a mending pass
       on the routed design left 3,877.
       Moving each macro so that its pin edge lies on an M5 track
       (pnr/macro_snap.tcl, now part of the flow) left 163, all on M5 and
       its vias beside pin-dense macro edges. A flow that ends with
       violations has no extraction, so such a unit gets no slack figures.
   * - timing
     - see the Synthesis section of the README (``make synth``). Every unit
       and top meets 3000 ps by the layout estimate. By ideal-clock timing
       ``tnv_be`` misses by 708 ps (from the ``seq_msg_valid`` input into its
       completion queue), ``tnv_cmd`` by 348 ps (from the ``fn_map`` input
       into the admin executor), ``tnv_dptr`` by 135 ps (from its held
       descriptor read pick into the next read address of a walk, 60 cells
       deep), ``tnv_cpl`` by 67 ps (from the ``fn_stop`` input into the MSI-X
       request queue), ``tnv_dma`` by 31 ps (from the host's write response
       input into the write engine's AW register), the client top by 215 ps
       (from the host read engine's ID register into the write address of its
       reorder buffer) and the enterprise top by 601 ps (``tnv_cmd``'s decode
       register into the tag table of its last stage). The ``tnv_dptr`` path
       did not change when transfers began to be kept per function, and the
       same run on the RTL before met with 78.6 ps, so the cause of that miss
       is not known. The ``tnv_cmd`` miss grew from 186 ps, through 236 ps
       with the grant lists and 348 ps with their admin lists, on a path
       whose logic did not change, and the grant lists added 32 macros. Registering ``tnv_be``'s sequence message input
       once took its miss to 447 ps but let ``fn_flr`` fall before FLR_DONE
       was taken. ``fn_flr`` now waits for the FLR_DONE report from
       ``tnv_be``, so that change could be tried again. These misses stand
       after the second attempt at the block's timing. The figures of
       ``tnv_cmd``, ``tnv_dptr``, ``tnv_arb`` and ``tnv_dma`` were measured
       on the present RTL, and those of both tops on the present RTL except
       the admin lists of ``tnv_cmd``'s grant lists. The others come from
       earlier RTL, since which ``tnv_fn`` changed only in its assertions
       and ``tnv_pi`` only by a type added to its package. Runs of the tops
       on nearly the same RTL have moved by more than 100 ps between
       attempts.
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
- The function map makes ``tnv_cpl`` more than twice as large:
  ``make synth-tnv_cpl`` gave 59,819 cells and 15,691 um2, against 21,376
  cells and 11,354 um2 with the static split. The reserve lanes took it to
  71,322 cells and 17,606 um2. Most of it is the coalescing
  enable of each of the 544 vectors, which selects its owner's state out of
  32 functions, and the owner lookups of the MSI-X request and pending scan.
  A table of coalescing enables kept per vector and updated when a
  function's state changes would remove most of it.
- The FLR clear of MSI-X entries takes the function's ``vec_base`` and
  ``vec_count`` from ``fn_map`` when the clear starts, and the masks and
  pending bits from ``vec_owner`` at the done report. An FN_CONFIG for the
  function between the two would clear a different set of entries than of
  masks. Firmware has no reason to send one during an FLR, and no test does.
- No top-level test sends an FN_CONFIG whose ranges overlap another
  function's. The overlap fault is shown by the ``tnv_fn`` testbench only.
- The Murphi model of the context pipeline has one CQ, because a second CQ
  did not finish. A CQ number changed by a CreateSq ahead is checked only by
  directed cases in the ``tnv_qctx`` testbench. The model takes about 220 s on
  8 cores and may pass five minutes on a smaller machine.
- The Murphi model of the queue protocol is too small to reach the DR-1 case
  (SQHD given as the fetch head). The top-level tests cover DR-1.
- In the enterprise build one function's looping SGLs can hold all 8 of its
  walks, four chasing and four waiting, so its own PRP commands wait until
  the loops end. The specification's caps promise no more, so sgl_loop_walks
  and sgl_mover_park, whose queues share one function, run on the client
  build only.
- Admin commands walk PRP1 and PRP2 whatever PSDT holds, and no test sends
  an admin command with PSDT 01b or 10b.
- Several timing changes (in ``tnv_cmd``, ``tnv_dma``, ``tnv_dptr`` and
  ``tnv_qctx``) keep the behaviour and have no test of their own. The
  synthesis figures and the unchanged unit and top-level tests are their only
  evidence.
- Two functions that each fill their 8 walks and their 8 entries of
  ``tnv_dptr``'s deferred store, with looping SGLs for example, take every
  walk and the whole store in the enterprise build. A transfer of a third
  function then finds no walk and no entry, holds ``xfer_ready`` low, and the
  transfers behind it on the channel wait with it until one of those walks
  ends. One such function alone leaves 8 walks and 8 entries to the others.
- slot_sgl_chase passes with its slowest command of functions 15 and 26 at
  18,389 cycles against the bound of 20,000 (``make test``), because those
  functions share the 8 walks that function 7's loops leave.
- Two functions that chase with 2 tokens each keep them, so a third
  function's chasing walks wait until one of those chases ends, which for a
  looping SGL is at the 64-segment limit.
- The two rules that the queue protocol model found (no SQE of an SQ is taken
  while its REWIND result is outstanding, and no completion of a deleting
  SQ's command goes out before its CONSUME) are enforced in ``tnv_cmd`` and
  shown by its unit testbench only. Neither has a top-level test, and the
  model has not been rerun against the RTL.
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
- No top-level test depends on the host gate. With ``fn_gate`` tied low,
  reset_inflight, reset_traffic, reset_after_fault, disable_reenable,
  shutdown_reset, fn_reset and fn_flr still pass, since the units before
  ``tnv_dma`` stop the function's traffic first. Only flr_traffic raises the
  testbench's gate check then, and neither reset_inflight nor flr_traffic
  catches a gate that rises a cycle late. The formal proof of the gate is the
  only evidence at the bound.
- By reading ``tnv_rst``: an FLR_REQUEST taken in the cycle a controller
  reset's done report is granted restarts the sequence as an FLR, and the
  done report still goes out as a Disable, so CSTS.RDY clears before the
  FLR's own register reset. No run has reached this case.
- ``tnv_cmd`` reads no SQE of a stopped function again, and relies on
  ``tnv_arb`` taking the refetches it asked for before the stop.
- MSI-X table accesses in ``tnv_cpl`` wait out the table clearing sweep
  after reset (65 cycles in the client build, 544 in the enterprise build).
- A function's AER completions pass ``tnv_cpl`` one at a time, so a second
  one of the same function waits in ``tnv_cmd`` while the first waits for
  room in the admin CQ. Only the top-level test ``aer_admin_cq2`` and the
  unit testbenches run AER completions, and no top-level test fills the
  admin CQs of several functions at once. A lane takes the end of its slot a
  cycle late, and the wake by a credit result in that very cycle is not
  aimed at by any test.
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
- ``tnv_cmd`` returns a freed tag's credit one cycle later than before, since
  the tag's function is read from a table of its own (eight
  ``fakeregfile_128x64`` macros in the enterprise build, each 6 bits used of
  64).
- The share test of the ``tnv_arb`` enterprise testbench keeps the tag pool
  full, so every fetch takes its whole size. With tags short, fetches shrink
  and the shares move away from the weights, which no test measures.
- Interrupt coalescing keeps its counts in two copies of a 16-bit state
  RAM, one read by the entries and one by the scan. On the ASAP7 macros they
  use 16 of every 64 bits and take 10 of the 27 macro tiles that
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
  abort_before_be holds ``be_req`` this way. No test fills the target's CQ.
  A Delete I/O SQ that meets a command still queued for ``be_req`` kills it
  through the same kept kill, which only ``unit_rst`` and ``unit_be`` reach.
- ``tnv_be`` takes the reset of a function from ``fn_stop_early``, which is
  combinational from ``seq_req`` of ``tnv_regs`` and from ``seq_evt`` of
  ``tnv_be`` through ``tnv_rst`` to ``be_req_valid`` and the TRANSFER_DONE
  status. ``make synth-tnv_be`` puts ``fn_stop`` at the unit's worst
  layout-estimate path (5.5 ps of slack, into ``flr_done_valid``), and the
  whole path across the three units is timed only in the tops.
- The stop of step 1 is in time only when ``tnv_regs`` raises ``seq_req`` in
  the cycle after the CC write is taken. By reading ``tnv_regs``, a CC write
  that waits while another function's enable runs raises it later, so a
  COMMAND or a clean TRANSFER_DONE of the function can still be shown after
  the write was taken. No test sends such a write.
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
- An FLR that starts while ``tnv_regs`` is still creating the function's
  admin queues relies on the creation ending within the first quiet window
  of the FLR (16 cycles). A queue context channel held off longer than that
  could let the creation land after the queue clears and leave the admin
  queue pair valid after the FLR. No test drives this case.
- The reset and shutdown waits of ``tnv_rst`` trust each unit to raise its
  busy level within 8 cycles of ``fn_stop`` or ``fn_quiesce``, and hand-offs
  between units to leave the levels low for fewer than 8 cycles. The unit
  testbench checks ``tnv_rst`` against this rule, and no test checks the
  other units against it yet.


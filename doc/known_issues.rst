Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every failing test and every weakness found by a test, a model, a
proof attempt or by reasoning. A test named here runs in ``make test`` and its
failure does not fail CI while it is listed in dv/tests/known_failures.txt.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - why it fails
   * - unit_dma_enterprise
     - protected Reads of 4096 + 8 byte extended blocks over 4 KiB PRP
       pages put a host write beat in 49.3% of cycles, against the 85% of
       the other rate targets (512 + 8 byte blocks give 85.7%). Every page
       boundary falls inside a block, and the buffer-to-host mover reads and
       checks a block once for each segment that touches it, so most blocks
       are read twice. Keeping the checked block's tail per walk, as the
       host-to-buffer mover keeps its joined beat, would remove the second
       read.
   * - reset_inflight_enterprise
     - a COMMAND of function 0 is presented by ``tnv_be`` after the
       function's reset began.
   * - flr_traffic
     - a TRANSFER_DONE with success leaves ``tnv_be`` after the FLR began.
   * - abort_before_be
     - an Abort whose target has not yet reached ``tnv_be`` answers DW0 1,
       and the target runs to success. ``tnv_rst`` gets ``KillUnknown`` and
       asks again 16 cycles later. Why the later tries do not mark the
       target has not been found yet.
   * - pi_ref_last_128k_enterprise, pi_tag_misses_enterprise,
       pi_formats_enterprise, pi_type2_type3_enterprise,
       pi_fused_enterprise, random_mix_pi_enterprise,
       corrupt_pi_ci_enterprise
     - separate metadata moves without PI checks unless PRACT is set with
       MS 8 (see the feature below), so the PI misses these tests place on
       the four separate formats (NSIDs 11, 13, 16 and 18) complete with
       success or Compare Failure. Every failure of the five directed tests
       is on one of those formats, and ``pi_full_beats`` passes. In
       random_mix_pi and corrupt_pi_ci the concurrent assertion
       ``a_plain_in_order`` of ``tnv_dma_b2h_pi`` also fails, first near
       cycle 9,000 as traffic starts, which has not been looked into.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - protection information with separate metadata (enterprise)
     - Both movers hold ``tnv_pi`` and check extended blocks and PRACT with
       MS 8 (``unit_dma``). Other separate metadata moves as plain bytes
       without checks, because the walk shows it after all the data while
       ``tnv_pi`` needs each block's metadata with the block. The mover
       would have to read a PRP command's MPTR buffer itself, block by
       block. The top-level PI tests check separate metadata as the
       section's opening sentence asks, so they miss on these formats.

Targets and checks not yet met or run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - performance targets
     - every target is met on both builds (README, Measured results), on
       runs without protection information. No top-level run has more than
       three functions. The 20,000-command corrupted run with PI on the
       enterprise build (``make corrupt-full``) is below its 99.5 % target,
       with 71.82 % and 73.04 % on seeds 1 and 3, until the buffer-to-host
       mover holds ``tnv_pi``.
   * - corrupt_pi, seed 2 (``make corrupt-full``)
     - the run stalls after 10,731 completions with 294 commands
       outstanding, the oldest a Read of one block of the 4096 + 8 separate
       type 3 format. The cause has not been looked for, and it may belong
       to the Read path that does not hold ``tnv_pi`` yet.
   * - formal proofs
     - ``make formal`` runs outside CI and fails. The queue context proof
       (three queues of four entries, k-induction at depth 5), the tag pool
       proof (four tags, depth 6) and the queue context half of "one entry
       per command, never into a full CQ" (depth 5) close. The back-end tag
       order proof closes at two tags (k-induction, depth 8) with the reset
       sequencer idle, and at four tags its induction step fails on the
       release queue bound. The ``tnv_cpl`` half of the completion proof is
       not written. "No host request after enable falls" (bounded, depth 48,
       on the whole top) found a counterexample at step 36 while the host
       gate rose a cycle after ``fn_stop``. With the gate rising together
       with ``fn_stop``, and before ``tnv_cmd`` and ``tnv_be`` were connected
       to ``tnv_rst``, it found none in steps 0 to 46, and step 47 was stopped
       unsolved after 45 minutes. It has not been rerun on the present RTL.
       The queue context proof assumes that UNRESERVE gives back only a
       reservation no command holds, so the real AER flow is outside it.
   * - coverage, layout
     - ``make coverage`` does not exist yet. ``make pnr``, equivalence of
       routed netlists and the gate-level test from X have not been run.
   * - timing
     - see the Synthesis section of the README (``make synth``). Every unit
       and top meets 3000 ps by the layout estimate. By ideal-clock timing
       ``tnv_be`` misses by 551 ps (``seq_msg_valid`` input, and the
       response tag register through the per-function transfer counts),
       ``tnv_cmd`` by 202 ps (from the ``fn_map`` input into the admin
       executor), ``tnv_cpl`` by about 105 ps (from the ``ctrl_reset`` input), the
       client top by 111 ps (``tnv_cmd``'s decode register into its fetch
       table) and the enterprise top by 301 ps (``tnv_be``'s response tag
       register into its per-function transfer counts), with many failing
       endpoints. Registering ``tnv_be``'s sequence message input took its
       miss to 447 ps but let ``fn_flr`` fall before FLR_DONE was taken, so
       it was not kept. These are the second attempt at the block's timing;
       the misses stand as listed.
   * - RAM macros
     - the platform's Verilog views of ``fakeram7_256x256`` and
       ``fakeram7_256x32`` OR the write data into the stored word, and its
       view of ``fakeregfile_128x64`` has one port against the two of its
       Liberty. A gate-level simulation must therefore use our models of
       the macros. None has been run.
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
- ``make synth-tnv_dma`` with both protection stages gives 221,974 cells and
  65,831 um2, and meets the clock by the layout estimate (97.6 ps) but not by
  ideal-clock timing (-250.6 ps). The worst path runs from the host-to-buffer
  stage's state register through the restore decode, which loads the 2,731
  state bits of ``tnv_pi`` and is left unbuffered in that model. Synthesis
  also cuts the 16 by 273-bit job queue of the buffer-to-host stage to one
  word, so that queue is not in the cell count or area and its self-check
  stays open. Why it does so has not been found.

- A Write stay that parks in the middle of a buffer burst pads the rest of
  the burst with empty strobes, so walks that interleave often within one
  4 KiB page cost buffer write bandwidth. No rate test interleaves PI walks.

- An FN_CONFIG taken while a function's enable sequence runs (CC.EN 1,
  CSTS.RDY 0) is allowed by the specification and applied, but the admin CQ
  being created keeps the vector of the ``vec_base`` read when the sequence
  started. No test sends one at that moment.
- The function map makes ``tnv_cpl`` more than twice as large:
  ``make synth-tnv_cpl`` gives 59,819 cells and 15,691 um2, against 21,376
  cells and 11,354 um2 with the static split. Most of it is the coalescing
  enable of each of the 544 vectors, which selects its owner's state out of
  32 functions, and the owner lookups of the MSI-X request and pending scan.
  A table of coalescing enables kept per vector and updated when a
  function's state changes would remove most of it.
- The FLR clear of MSI-X entries takes the function's ``vec_base`` and
  ``vec_count`` from ``fn_map`` when the clear starts, and the masks and
  pending bits from ``vec_owner`` at the done report. An FN_CONFIG for the
  function between the two would clear a different set of entries than of
  masks. Firmware has no reason to send one during an FLR, and no test does.
- ``tnv_be`` drops an FN_CONFIG for a function whose CSTS.RDY is 1 as a
  protocol fault, so the same check in ``tnv_fn`` never fires in the whole
  design and is reached only by its unit testbench.
- ``tnv_fn`` does not check that the ranges of different functions are kept
  apart. When two valid functions claim one vector, the later FN_CONFIG owns
  it, and the other function's MSI-X accesses still reach its table entry.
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
- Synthesis cuts the 16-entry queue of deferred segment walks in
  ``tnv_dptr`` (``u_defer``) to one word in both tops and in the unit, and
  warns that the netlist then differs from the source. Why it finds the other
  words unused has not been worked out, and no gate-level run checks it.
- The two rules that the queue protocol model found (no SQE of an SQ is taken
  while its REWIND result is outstanding, and no completion of a deleting
  SQ's command goes out before its CONSUME) are enforced in ``tnv_cmd`` and
  shown by its unit testbench only. Neither has a top-level test, and the
  model has not been rerun against the RTL.
- ``tnv_cmd`` holds the completions of deleting SQs in a buffer of 8. When it
  is full and another one comes, the oldest leaves without waiting for its
  CONSUME, since stalling the last stage could hold back the refetched SQE
  that the CONSUME needs. Up to 4 fused commands can wait for a refetched
  partner, and a fifth completes with Missing Fused Command. Only 8 Delete
  I/O SQ commands can wait at once.
- ``tnv_cmd`` reads no SQE of a stopped function again, and relies on
  ``tnv_arb`` taking the refetches it asked for before the stop.
- ``tnv_cpl`` lets reserve requests (AER completions) hold at most 4 of its 8
  slots, so a fifth parked one blocks ``tnv_cmd``'s completion channel. MSI-X
  table accesses wait out the table clearing sweep after reset (65 cycles in
  the client build, 544 in the enterprise build).
- Every segment is its own buffer region in ``tnv_dma``, so a buffer beat
  shared by two segments (a segment boundary that is not 64-byte aligned) is
  written or read twice, once for each. The channel to a mover parks a walk
  whenever it has no segment ready, even for one cycle, so walks switch more
  often than they need to.
- The buffer-to-host mover starts a walk's next transfer only after the last
  beat of the walk's previous transfer has left its aligner.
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
- ``fn_flr`` falls in the cycle after ``tnv_rst`` hands FLR_DONE to
  ``tnv_be``, which holds FLR_DONE in its output register until ``be_req``
  takes it. An access in between is served with OKAY although the
  specification gives SLVERR until FLR_DONE is taken.
- ``tnv_rst`` learns nothing from ``tnv_be`` about commands that never reach
  it, so an Abort of a command that ``tnv_cmd`` executes itself (an AER, a
  queue command, or the Abort itself) waits for 64 tries 16 cycles apart,
  about 1,100 cycles, before it answers not aborted. A deletion that meets
  such a tag waits the same.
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


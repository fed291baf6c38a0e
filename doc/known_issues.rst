Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every failing test and every weakness found by a test, a model, a
proof attempt or by reasoning. A test named here runs in ``make test`` and its
failure does not fail CI while it is listed in dv/tests/known_failures.txt.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - state
   * - ``tnv_pi`` (protection information)
     - absent, so the enterprise build has no PI and no metadata path. The
       movers keep a pass-through stage where it goes.
   * - ``tnv_rst`` (Abort, controller reset and FLR under traffic, shutdown)
     - absent. Abort completes with DW0 bit 0 set (not aborted). CC.EN may
       only be cleared with no command in flight. CSTS.SHST reaches 10b one
       cycle after the CC.SHN write instead of after SHUTDOWN_DONE. FLR,
       FLUSH, SHUTDOWN and FLR_DONE are never sent, so every FLUSH_DONE and
       SHUTDOWN_DONE is taken as a protocol fault, and FLR_REQUEST is ignored.
       The reset sequence after a back-end tag fault (design review DR-18)
       therefore does not exist yet.
   * - SGL walks
     - a command with PSDT 01b or 10b ends its walk at once with Invalid
       Field in Command. The limits of four walks chasing segments (DR-9) and
       256 descriptors per command, and the parking of a mover whose next
       segment is not ready (DR-14), come with SGL.
   * - separate metadata
     - MPTR is ignored and no metadata segment is produced.
   * - interrupt coalescing
     - Set Features Interrupt Coalescing and Interrupt Vector Configuration
       are stored in ``tnv_cmd`` but reach no vector, and every completion
       sends its message at once.
   * - per-function command quota
     - ``tnv_fn`` gives ``tag_quota`` in ``fn_map``, but ``tnv_arb`` has no
       port for it yet, and the admin tag reserve of ``num_fn`` tags is shared
       by all functions rather than held per function.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - tests
     - reason
   * - sgl_rw, sgl_limits, sgl_self_segment, sgl_invalid, sgl_compare,
       sgl_fused, random_mix_sgl, corrupt_sgl_ci, sgl_loop_walks
     - SGL walks are not built, so every command with PSDT 01b completes
       with Invalid Field in Command
   * - sgl_mover_park
     - SGL walks and mover parking are not built, so the SGL Writes end at
       once and nothing is parked
   * - perf_write_128k
     - SGL walks are not built, so the SGL Writes move no payload. The PRP
       share passes (93.7 %, seed 1).
   * - sgl_meta
     - written for the enterprise build, which does not move separate
       metadata yet. It is not in the test list until the list can name a
       build, since the client build has no metadata.

Targets and checks not yet met or run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - performance targets in the enterprise build
     - the targets are stated for the enterprise build with 32 queues at
       depth 32. The top-level testbench runs the client build only, so the
       figures in the README are client figures with fewer queues.
   * - 128 KiB write payload share
     - 90 % in the ``tnv_dma`` testbench, whose writes make no PRP list
       reads. At the top level perf_write_128k measures 93.7 % for PRP lists
       (``make test``, seed 1), and the SGL half waits for SGL walks.
   * - enterprise build tests
     - lint and elaboration run on it, and the ``tnv_arb`` unit testbench
       has an enterprise variant. No top-level test runs it.
   * - formal proofs
     - ``make formal`` runs outside CI and fails. The queue context proof
       (three queues of four entries, k-induction at depth 5), the tag pool
       proof (four tags, depth 6) and the queue context half of "one entry
       per command, never into a full CQ" (depth 5) close. The back-end tag
       order proof closed on ``tnv_be`` before its fused-pair hold was added
       and is undecided on the present RTL after 33 minutes. The ``tnv_cpl``
       half of the completion proof is not written, and "no host request
       after enable falls" (bounded, depth 48) cannot be proved before the
       reset sequencer exists. The queue context proof assumes that UNRESERVE
       gives back only a reservation no command holds, so the real AER flow
       is outside it. Three planted faults of the proof set were not rerun at
       the depth they need.
   * - coverage, layout
     - ``make coverage`` does not exist yet. ``make pnr``, equivalence of
       routed netlists and the gate-level test from X have not been run.
   * - timing
     - synthesis at the slow corner meets 3000 ps only by the layout
       estimate, with little margin (4 to 64 ps on qctx, arb, cmd, dma and
       the client top). The ideal-clock timing of the same netlists misses by
       up to 118 ps in the enterprise top, on the ``tnv_arb`` tag credit loop,
       the ``tnv_qctx`` compute stage, the ``tnv_cmd`` fetch table searches and
       the ``tnv_dma`` request splitter. RAM wrappers are synthesized as
       flops cut to one word rather than macros, so RAM timing is not in
       these figures.
   * - RAM macros
     - the ``TNV_ASAP7_MACROS`` branch of the RAM wrappers has no committed
       test of the one-port wrapper, and assumes that a macro's read data
       holds during a write and while not read.

Weaknesses
----------

- The Murphi model of the context pipeline has one CQ, because a second CQ
  did not finish. A CQ number changed by a CreateSq ahead is checked only by
  directed cases in the ``tnv_qctx`` testbench. The model takes about 220 s on
  8 cores and may pass five minutes on a smaller machine.
- The Murphi model of the queue protocol is too small to reach the DR-1 case
  (SQHD given as the fetch head). The top-level tests cover DR-1.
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
  I/O SQ commands can wait at once. ``tnv_cmd.sv`` is 880 lines, about 320 of
  them ports and instances.
- ``tnv_cpl`` lets reserve requests (AER completions) hold at most 4 of its 8
  slots, so a fifth parked one blocks ``tnv_cmd``'s completion channel. MSI-X
  table accesses wait out the table clearing sweep after reset (65 cycles in
  the client build, 544 in the enterprise build).
- ``tnv_dptr`` caps every function at 8 walks in every build, so the
  one-function client build uses only 8 of its 16 walks.
- ``tnv_dma`` writes a bit bucket of a host-to-buffer walk to the buffer as
  zeros, and an AR or AW already in its output register when the function
  gate rises still goes out.
- ``tnv_qctx`` trusts its requesters:
  a POST without a reservation, or a REWIND after its slot's POST, is caught
  only by simulation assertions.
- ``tnv_be`` has a combinational path from the tag information RAM through a
  ``num_tags``-wide select into ``xdone_ready``. A Compare that gets DONE
  without a GRANT fails its fused Write even when the DONE status is success.
- The synthesis lint warns of reads that can pass the end of arrays whose
  depth is not a power of two (RAM wrappers of 65 and 544 words, the ``qop``
  array of ``tnv_qctx``, per-function arrays of ``tnv_arb``).

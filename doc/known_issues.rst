Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every failing test and every weakness found by a test, a model, a
proof attempt or by reasoning. A test named here runs in ``make test`` and its
failure does not fail CI while it is listed in dv/tests/known_failures.txt.
No test fails at present.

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
   * - ``tnv_fn`` (function manager)
     - absent. The enterprise build uses a static split of queues and vectors
       per function in ``tnv_cpl`` and ``tnv_cmd``, FN_CONFIG is applied only
       by ``tnv_cmd``, and an FN_CONFIG for a ready function is not detected
       as a protocol fault.
   * - reset sequences under traffic
     - ``tnv_rst`` runs controller reset, shutdown and FLR, but in
       ``tnv_top`` the busy levels of ``tnv_cmd``, ``tnv_be`` and
       ``tnv_dma`` are tied low, FLUSH and SHUTDOWN are answered inside the
       top instead of on ``be_req``, FLR_REQUEST has no source, and
       ``fn_stop`` and ``fn_quiesce`` reach only ``tnv_regs``, ``tnv_cpl``
       and (as ``fn_gate``) ``tnv_dma``. A reset therefore does not wait for
       commands in flight, and no FLUSH, SHUTDOWN or FLR_DONE leaves the
       block, so every FLUSH_DONE and SHUTDOWN_DONE is still a protocol fault.
       These ties go when the units get their ports.
   * - Abort and SQ deletion of live commands
     - the search in ``tnv_rst`` is built and tested at unit level, but
       ``tnv_cmd`` and ``tnv_be`` have no ``kill_req`` or ``kill_tag`` ports
       yet, so Abort completes with DW0 bit 0 set and touches nothing.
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
     - ``tnv_arb`` has no port for the quotas, and the admin tag reserve of
       ``num_fn`` tags is shared by all functions rather than held per
       function.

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
     - measured at unit level only (90 % in the ``tnv_dma`` testbench, whose
       writes make no PRP list reads). No top-level test measures it yet.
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
       after enable falls" (bounded, depth 48, on the whole top with the
       ties of ``tnv_top``) fails at step 36. A fetch read that
       ``tnv_dma`` loads into its AR register in the cycle before
       ``fn_gate`` rises shows ``ar_valid`` three cycles after the CC write
       is taken, one cycle past the window of step 2 of the controller
       reset. The queue context proof assumes that UNRESERVE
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
- The queue protocol model found two rules that ``tnv_cmd`` does not enforce
  yet: no SQE of an SQ should be taken while that SQ's REWIND result is
  outstanding, since a stale REWIND can otherwise succeed after the host has
  refilled the slot; and no command of an SQ being deleted should complete
  before its CONSUME is accepted. Neither case has a top-level test yet.
- In ``tnv_cmd`` a slot waiting for a refetch holds back the CONSUME of every
  later fetch of every SQ until it resolves (SQHD lags, never leads). A fused
  SQE that needed a refetch completes with Missing Fused Command, with its
  partner. Only 8 Delete I/O SQ commands can wait at once. ``tnv_cmd.sv`` is
  776 lines, about 280 of them ports and instances.
- ``tnv_cpl`` lets reserve requests (AER completions) hold at most 4 of its 8
  slots, so a fifth parked one blocks ``tnv_cmd``'s completion channel. MSI-X
  table accesses wait out the table clearing sweep after reset (65 cycles in
  the client build, 544 in the enterprise build).
- ``tnv_dptr`` caps every function at 8 walks in every build, so the
  one-function client build uses only 8 of its 16 walks.
- ``tnv_dma`` writes a bit bucket of a host-to-buffer walk to the buffer as
  zeros, and an AR or AW already in its output register when the function
  gate rises still goes out.
- CLEAR of an SQ leaves its CQ's count of attached SQs alone, so a CQ can be
  deleted only after it is cleared too. ``tnv_qctx`` trusts its requesters:
  a POST without a reservation, or a REWIND after its slot's POST, is caught
  only by simulation assertions.
- ``tnv_be`` has a combinational path from the tag information RAM through a
  ``num_tags``-wide select into ``xdone_ready``. A Compare that gets DONE
  without a GRANT fails its fused Write even when the DONE status is success.
- ``fn_flr`` falls in the cycle after ``tnv_rst`` hands FLR_DONE to
  ``tnv_be``. If ``tnv_be`` holds FLR_DONE in a queue before ``be_req``, an
  access in between is served with OKAY although the specification gives
  SLVERR until FLR_DONE is taken.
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
- The synthesis lint warns of reads that can pass the end of arrays whose
  depth is not a power of two (RAM wrappers of 65 and 544 words, the ``qop``
  array of ``tnv_qctx``, per-function arrays of ``tnv_arb``).

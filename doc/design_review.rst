Design review
=============

Before design work the architecture was reviewed against the requirements by
readers who had no part in it. They worked concrete cases through it (requests
meeting on the same state, full queues, errors and resets in mid-operation)
and recomputed its budgets. Every fault below was shown with its failing case.
Rows DR-1 to DR-12 were fixed in the architecture before any RTL was written.
Rows DR-13 to DR-18 come from a second review of the fixed plan, and their
rules are part of the interface specification. The review found no fault in
the idle doorbell budget (28 of 30 cycles), the 66 host write beats of a
4 KiB read against 72 cycles, the number of tags and read IDs needed, the
reorder buffer size, or the depth of the CRC and byte rotator. No requirement
was eased.

Later faults were fixed in the RTL. Row DR-19 was found by a random test,
row DR-20 by reasoning about the reset path, and rows DR-26 and DR-27 by
reading the RTL. Rows DR-28 to DR-33 were found in the RTL by a model, a
proof attempt, a four-state run or by reasoning. Rows DR-21 to DR-25 come from a review of
the change that fixes them, which also banks the reorder buffer and changes
the port budgets. That review worked the grant hold of the interrupt entry
and the AER acknowledgement through an AER on a full admin CQ, a reset
during the wait and an unmask message ahead of entries, and found no fault
there.

The covered-by column names the tests that show each fix on the present RTL.
A top-level test runs on both builds unless the row names one. A unit
testbench runs on seeds 1 and 2, and its enterprise variant, where it has
one, on seed 1, as ``make test`` runs them. The last column says how the row
was confirmed on the present RTL. "Passed" means that every simulation named
in the row was run on those builds and seeds and passed, and that each
deliberate test bug it names was applied to a copy of the RTL and made its
test fail. The Murphi models were run as ``make model`` runs them, on two
threads, and each found no error within five minutes. The synthesis target
named in a row was run and passed, with the figures of the Synthesis section
of the README. A proof was not run again, and is relied on because ``make
formal`` lists no proof as a known failure. "Planned" means that the fix
is not yet on the RTL, so the row has not been confirmed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 29 16 8

   * - id
     - failing case
     - severity
     - fix
     - covered by
     - confirmed
   * - DR-1
     - SQHD was the fetch head, which moves when the fetch read is issued. A
       CQE written while that read was outstanding told the host the slots
       were free. The host overwrote them before they were read, so old
       commands were lost and new ones ran twice.
     - high
     - SQHD is a consumed head, which moves only over slots whose SQEs have
       returned and been accepted.
     - every top-level test, whose host model fails an entry whose SQHD passes
       a slot whose SQE has not returned (read_reorder, err_sqe_fetch,
       multi_queue); tnv_qctx unit testbench
     - passed
   * - DR-2
     - A fused Compare at the end of a fetch (block end, burst end or credit
       limit) waited for its Write, which needed a CQ credit that only the
       Compare's own completion could return. Eight SQs on one 8-entry CQ
       deadlocked, and reset, shutdown or SQ deletion could stop the fetch it
       waited for.
     - high
     - The Compare is dropped and the fetch head rewound if no later fetch is
       in flight. The SQ's next fetch takes both SQEs with two credits. Pairs
       on a 2-entry CQ complete with Missing Fused Command.
     - fused_block_boundary, fused_wrap, fused_eight_sq, fused_missing,
       fused_cq2, and reset_fused_split, shutdown_fused_split and
       delete_fused_split for a split pair; queue protocol model
     - passed
   * - DR-3
     - A Compare read its host data through the reorder buffer while the
       read-direction PI path belonged to a Read waiting for a PRP list beat
       queued behind that host data. The in-order drain stopped and every
       fetch and transfer hung.
     - high
     - Compare is moved by the buffer-to-host mover, which issues its host
       reads only after taking the command, so the comparator waits only on
       buffer reads.
     - compare_beside_list_read (the Read's PRP list read among the Compare's
       data reads in at least 6 of 24 rounds); tnv_dma unit testbench (Compares
       in the random mixes, beside SQE fetches and descriptor reads)
     - passed
   * - DR-4
     - An AER held its admin CQ reservation until an event came. With a
       2-entry admin CQ, an AER followed by Create I/O CQ hung the admin
       queue.
     - high
     - The AER gives its reservation back at decode. Its completion reserves
       an entry just before it is written and waits in the per-CQ stall
       while the CQ is full.
     - aer_admin_cq2; aer_full_fns (enterprise build, AER completions waiting
       on the full admin CQs of seven functions)
     - passed
   * - DR-5
     - An AER outstanding across a controller reset or FLR completed after
       the next enable, with a CID the host had reused, and was written
       without a reservation.
     - high
     - Controller reset and FLR discard the function's outstanding AERs and
       pending events.
     - disable_reenable (AER discarded, CID reused); reset_aer_discard
       (outstanding AERs and a pending event across a controller reset and an
       FLR); tnv_cmd unit testbench
     - passed
   * - DR-6
     - Abort freed a tag whose COMMAND the back end still held. The tag was
       reused, the old GRANT landed on the new command's data, and the real
       GRANT then set CFS in every function.
     - high
     - A tag is freed only after its DONE or before its COMMAND. A marked tag
       skips its walk at the GRANT, sends a failed TRANSFER_DONE and
       completes at its DONE.
     - be_tag_fault, abort_at_be, abort_before_be, abort_in_transfer,
       abort_shared_cq, abort_full_cq, with the back-end model failing a
       COMMAND on a tag it still holds; tnv_be unit testbench (message order,
       injected faults, kills in every tag state)
     - passed
   * - DR-7
     - A controller reset freed a tag while its mover still had payload reads
       draining into a buffer that the back end had given to another
       function. A gated write also stalled the shared mover for every
       function, and wrote stale data after the next enable.
     - high
     - Gated host requests complete locally with an error. TRANSFER_DONE
       waits until the walk and mover have released the tag and every
       transaction of the tag has its response.
     - reset_inflight (500 commands in flight); reset_stale_writes (host writes
       and buffer reads open at the gate, no old write after the new enable);
       tnv_dma unit testbench (gated function)
     - passed
   * - DR-8
     - The queue context pipeline forwarded only from its compute and write
       stages, but with the RAM read two or three stages ahead of the write
       a third operation read stale data. A fetch and a doorbell three cycles
       apart ran eight commands twice, and in the other order lost the
       doorbell.
     - high
     - Every operation written after a read was issued is forwarded to it,
       with a register holding the last word written.
     - tnv_qctx unit testbench (every operation pair at distances 1 to 4,
       against its reference model); context pipeline model
     - passed
   * - DR-9
     - Each SGL segment hop costs a host round trip, so a looping SGL held a
       walk for about 26,000 cycles. One VM with 16 such commands held all
       16 walks and stalled the transfers of every function.
     - high
     - At most 8 walks per function, and at most 4 walks chasing segments
       with no data segment ready.
     - sgl_loop_walks (client build); tnv_dptr unit testbench (at most four
       looping walks reading segments, and a second function's transfers each
       finishing within 4,000 cycles beside one function's loops)
     - passed
   * - DR-10
     - With two descriptor beats per walk, 128 KiB writes built from 4 KiB
       SGL data blocks kept only 82% of host read beats carrying payload,
       because a descriptor read returns behind about 400 cycles of payload.
     - medium
     - Four descriptor beats per walk, refilled while two are free.
     - perf_write_128k (PRP lists and 4 KiB SGL data blocks, at least 85 % of
       host read beats carrying payload); tnv_dma unit testbench
     - passed
   * - DR-11
     - The fetch sizing loop (a five-input minimum, the head add, then the
       bypass) came to about 4.2 ns against a 3.0 ns cycle.
     - medium
     - Operands that no bypassed value changes are reduced a stage early, so
       the loop is a three-value minimum and one add.
     - make synth-tnv_qctx, whose worst slack is 44.5 ps by ideal-clock timing
       and 42.1 ps by the layout estimate (README, Synthesis)
     - passed
   * - DR-12
     - An Abort scanning a one-port tag table of 1,024 entries blocked
       completions for over 1,024 cycles, and reading several entries a cycle
       needed wide words that every tag write would have to read back.
     - medium
     - A hash of SQ number and CID per tag, kept in flops, is compared in one
       cycle, and each candidate is confirmed by one read. The tag table is
       1R1W.
     - tnv_rst unit testbench (hit, late, retry after unknown, deletion scans);
       abort_at_be, abort_shared_cq, and abort_stages (an Abort's entry within
       300 cycles of its SQE at each stage of its target). The per-tag hash is
       kept in tnv_rst
     - passed
   * - DR-13
     - Two fused pairs on the same LBAs. Their COMMAND messages reached the
       back end separately, so the second Compare could read the media
       between the first Compare and its Write. Both Compares matched and the
       second Write overwrote the first, which breaks the atomic compare and
       write.
     - high
     - The two COMMANDs of a pair are sent back to back, Compare first, each
       linked to the other's tag. The back end holds every other command
       overlapping the pair's LBAs from the Compare's media read until the
       Write is committed or has failed.
     - fused_race (two pairs on one LBA, exactly one succeeds)
     - passed
   * - DR-14
     - A chained SGL of many zero-length data blocks, or with segments slow
       to arrive, held the shared mover. The 64-segment limit did not bound
       the descriptors inside the segments, and the mover waited for the
       walk's next segment while other commands had data ready.
     - high
     - A command may use 256 descriptors in all, zero-length data blocks
       included, and the next one ends the walk with an SGL error. A mover
       whose next segment is not ready parks the command and serves another.
     - sgl_limits, sgl_self_segment, sgl_mover_park (client build); tnv_dptr
       unit testbench (256 descriptors pass and 257 fail); tnv_dma unit
       testbench (parked walks beside PRP walks)
     - passed
   * - DR-15
     - One bad beat in an SQE fetch read failed all of its up to eight SQEs
       with Data Transfer Error and CID FFFFh. Good commands never ran and the
       host could not tell which ones were lost.
     - high
     - Each beat's error flag is used and good SQEs are decoded. A failed SQE
       is read again, up to two more times, with the consumed head held at
       its slot. Only after the third failed read does it complete with Data
       Transfer Error and CID FFFFh.
     - err_sqe_fetch (one bad beat read once, twice and three times); tnv_cmd
       unit testbench (refetch, three failed reads)
     - passed
   * - DR-16
     - A rewind racing a fetch. The Compare was dropped and its tag freed when
       the rewind was asked for, but a fetch of the same SQ issued in between
       made the rewind do nothing. That fetch started at the Write, so the
       Compare never ran and the pair was broken.
     - high
     - The dropped Compare keeps its tag until the rewind's result is known.
       If the head had moved, the Compare is kept and paired with the first
       SQE of the later fetch.
     - rewind_partner_race (the Compare paired with the first SQE of a read
       already in flight in some rounds and rewound in others, every pair
       succeeding); tnv_cmd unit testbench (REWIND passed by a FETCH). That no
       SQE is taken while the rewind's result is outstanding is seen by the
       unit testbench only (known issues)
     - passed
   * - DR-17
     - A fused pair on a busy shared CQ. The SQ marked for the pair needs two
       credits at once, while the other SQs on the CQ take each credit as it
       comes back. With eight SQs on one small CQ the pair could wait
       forever.
     - high
     - While a marked SQ waits for two credits, fetches of the other SQs on
       its CQ are held until the pair is fetched. One marked SQ per CQ is
       served at a time.
     - fused_eight_sq; fused_busy_cq (a pair rung beside three SQs that take
       every returned credit of a 4-entry CQ is read after at most 32 of
       their SQEs); tnv_arb unit testbench (pair hold)
     - passed
   * - DR-18
     - A reset after a back-end tag fault. A tag whose DONE was dropped as a
       fault, or never came, stayed in use, so the drain of a controller
       reset or FLR waited for it forever and CSTS.RDY never cleared.
     - high
     - Controller reset and FLR send FLUSH for the function. The back end
       answers FLUSH_DONE once it will send no further message and use no
       buffer for that function's old tags, and the block then frees every
       tag still held.
     - reset_after_fault; tnv_be and tnv_rst unit testbenches
     - passed
   * - DR-19
     - Found by the 20,000-command random run, after the plan reviews. A
       Compare still takes its host data through the in-order reorder
       buffer. Its beats sat behind an SQE beat that tnv_cmd could not take
       while its completion queue was full, the completions waited on the
       host write ID, and the head of that ID was a burst of the next Read
       whose data came only after the Compare finished. Nothing moved.
     - high
     - The buffer-to-host mover issues no write burst while a Compare it
       has taken is unfinished, so the write ID never waits on a Compare.
     - corrupt_20k (client build); tnv_dma unit testbench (Compare behind an
       SQE fetch)
     - passed
   * - DR-20
     - Drains rested on 16-cycle quiet windows. The waits of a reset,
       shutdown or FLR ended once the busy levels had been low for 16 cycles
       in a row, which trusted every unit to raise its level within 8 cycles
       and every hand-off to leave the levels low for less. Nothing checked
       that outside the ``tnv_rst`` unit testbench. An admin queue creation
       held off by the queue contexts during an FLR had no level at all, so
       the queue clears could pass it and leave the admin queue pair valid
       after the FLR.
     - high
     - Every unit's level covers each item of the function it holds, from
       the cycle after it takes the item until the next unit has taken it,
       and host and buffer transactions count until their responses. New
       levels cover FETCHes in ``tnv_arb``, operations in ``tnv_qctx`` and
       doorbells and the admin queue creation in ``tnv_regs``, and
       ``tnv_cpl`` counts a completion while its slot loads. A wait ends
       at the first low level, after only the fixed register delay that the
       interface specification gives in section Controller reset.
     - assertions a_drain_exact and a_drain_holds in every top-level run of
       both builds (reset_inflight, flr_traffic, fn_flr on the enterprise
       build); shutdown_traffic (a completion in a loading slot of tnv_cpl);
       tnv_rst unit testbench (disable_steps, flr_during_enable); tnv_regs unit
       testbench (flr_during_enable)
     - passed
   * - DR-21
     - The reorder buffer in four banks. A response beat whose write still
       waited in its bank's queue already counted as arrived, so the drain
       could read the bank's old word (an earlier command's SQE) with no
       error flag.
     - high
     - A beat and its error bit count as arrived only once they are written
       to the bank.
     - tnv_dma unit testbench with a bank conflict on every cycle, data and
       error bits checked; deliberate test bug P16
     - passed
   * - DR-22
     - The reorder buffer bank chosen by the low bits of the beat number.
       Every one-beat piece (a single-SQE fetch, a PRP list or descriptor
       read) lands in bank 0, which then serves one beat every two cycles
       and can hold ``rready`` low for about 120 cycles after a backlog.
     - medium
     - Each piece starts at the bank given by the number of beats issued
       before it, modulo 4, so the drain visits the banks in turn.
     - perf_read_4k_q32 and perf_write_128k still meet their targets;
       tnv_dma unit testbench with one-beat pieces back to back; deliberate
       test bug P17
     - passed
   * - DR-23
     - The completions of a deleting SQ held back until their CONSUME. Once
       their buffer is full the consumed head waits for an SQE read again,
       which must come through the reorder buffer drain, and ``tnv_cmd`` can
       take nothing more from that drain. Every function's reads stop.
     - high
     - Nothing that waits for the CONSUME rule holds back the drain. The
       CONSUME is counted in the SQ's in-flight count, so the entries need
       not wait.
     - delete_sqe_read_fail (a Delete I/O SQ while an SQE read of that SQ
       fails and later fetches are in flight)
     - passed
   * - DR-24
     - A Delete I/O SQ waiting for its SQ's in-flight count when the function
       is reset. The entries that the reset drops never leave the count, so
       the Delete's tag never ends and the drain never finishes.
     - high
     - A dropped entry leaves the count, and the reset releases a waiting
       Delete without an entry and frees its tag.
     - delete_ctrl_reset and delete_flr (a Delete with commands in flight
       during a controller reset and an FLR)
     - passed
   * - DR-25
     - Port budgets of 50 % each way leave nothing for the route between
       units or the clock skew, and a path straight through a unit gets no
       time at all.
     - medium
     - Input-to-register and register-to-output paths fit in 45 % of the
       period each (port delays of 55 %), and every path through a unit is
       registered.
     - ``make pnr`` of every unit with those constraints
     - partly run: ``tnv_fn``, ``tnv_rst`` and ``tnv_dptr`` pass, the other
       units do not yet (known issues)
   * - DR-26
     - Found by reading the RTL, after the plan reviews. The stop was
       combinational across three units. ``tnv_be`` took the
       reset of a function from a level that ``tnv_rst`` formed from
       ``tnv_regs``' request and ``tnv_be``'s own FLR_REQUEST event in the
       same cycle, so one path ran from the register block's decode through
       the reset sequencer to ``be_req_valid`` and the TRANSFER_DONE status.
     - medium
     - The stop is registered at each unit boundary: the request leaves
       ``tnv_regs`` from a register, ``tnv_rst`` drives ``fn_stop`` from its
       state, and ``tnv_be`` registers it at its input. The specification's
       counts grew by those registers and are stated once, as the stop
       cycle.
     - reset_gate_traffic, which fails with the host gate one cycle late or
       tied low (deliberate test bugs P1 and P2); the back-end model's COMMAND
       and TRANSFER_DONE checks in every reset test; tnv_rst proof "no host
       request after enable falls"
     - passed, proof relied on
   * - DR-27
     - Found by reading the RTL, after the plan reviews. A CC write behind
       another function's enable started its stop late.
       A CC write that cleared EN or set SHN waited while the shared enable
       sequencer worked for another function, and its request to
       ``tnv_rst`` went out only when that enable finished. A COMMAND or a
       clean TRANSFER_DONE of the function could follow the write.
     - high
     - Only a CC write that starts an enable, or one to the function whose
       enable runs, waits for the sequencer. Every other CC write starts
       its sequence at once.
     - reset_other_enable and shutdown_other_enable (enterprise build), of
       which reset_other_enable fails when a CC write waits behind another
       function's enable (deliberate test bug P5)
     - passed
   * - DR-28
     - Found by the ``queue_delete`` model. A command run by a mover
       completes without waiting for the CONSUME over its slot. When it is
       the SQ's last command, the Delete I/O SQ can complete while that
       CONSUME is still in ``tnv_cmd``, which then reaches a deleted or newly
       created SQ. The RTL relied on the CONSUME being a few cycles faster
       than any back-end completion.
     - high
     - The CONSUME is counted in the SQ's in-flight count, so the Delete
       completes only after it.
     - delete_consume_busy (the model's counterexample at the ports);
       ``unit_cmd`` and ``unit_qctx`` with deliberate test bugs P13 and P14;
       the ``queue_delete`` model with movers as fast as they can be
     - passed; P12 is not caught by delete_consume_busy (known issues)
   * - DR-29
     - Found by reasoning. Up to 4 fused commands could wait for a partner
       that is read again, and a fifth completed with Missing Fused Command
       although its pair was valid.
     - medium
     - A waiting fused command is stored at its partner's fetch table slot,
       one Compare and one Write place per slot, so a wait always finds room.
     - fused_many_sqs; ``unit_cmd`` with deliberate test bug P9; P8 against
       fused_many_sqs
     - passed, P8 and P9 caught
   * - DR-30
     - Found by reading the RTL. A completion entry with interrupts on had no
       bound. While the MSI-X request queue is full its slot does not ask for
       the entry grant, and the entry arbiter can pass it over each time.
     - medium
     - The entry grant holds on the slot of an entry that raises an
       interrupt instead of passing it over, so the entry waits for the
       MSI-X path a bounded time. The hold starts only once the entry has its
       CQ room, and a dropped entry releases it.
     - irq_many_vectors; ``cpl_lane`` and ``cpl_live`` proofs with
       interrupts on; ``unit_cpl`` with deliberate test bug P15
     - passed
   * - DR-31
     - Found by four-state simulation. The coalescing state RAM of
       ``tnv_cpl_coal`` was not cleared after reset, and from unknown values
       msix_change_pending and coal_basic fail ``a_one_writer`` and
       ``a_raise_reads_state``.
     - medium
     - A reset sweep clears the coalescing state before it is used.
     - interrupt coalescing unit testbench (``unit_coal``) started from
       unknown values, and coal_basic, coal_reset and msix_change_pending
       from unknown values; deliberate test bug P11
     - passed
   * - DR-32
     - Found by reasoning. ``tnv_cmd`` sends a tag's entry through a
       register, so a completion request of that tag can reach ``tnv_cpl``
       in the cycle in which the entry is written, which the ``tnv_cpl``
       proof assumed never happens.
     - medium
     - The entry is read in the tag table write cycle from the write, and
       the case is no longer assumed away.
     - tnv_cpl unit testbench (``unit_cpl``) with a request in the write
       cycle; ``cpl`` proof without the assumption, whose cover
       ``c_tagtab_same_cycle`` reaches the case
     - passed
   * - DR-33
     - Found by aer_full_fns. The EVENT_ACK of an AER completion went out
       while the completion still waited for room in a full admin CQ. A
       controller reset could then discard the entry after firmware had its
       EVENT_ACK.
     - medium
     - EVENT_ACK is sent only after the AER entry's host write response has
       returned without error, so a discarded completion or a failed write
       gets none.
     - aer_full_fns (one EVENT_ACK for each written entry, none for the
       discarded one); ``unit_cmd`` with deliberate test bug P10; P18
       against aer_full_fns
     - passed, P10 and P18 caught

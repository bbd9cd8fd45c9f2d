Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. A second review of the plan
followed, also by reading alone. Each row below is a fault shown with a
concrete case, the fix now in the design, and the test or run that covers it.
A covering test named here that does not yet exist or does not yet pass is
listed in the README's known issues. The last row was found by a unit
testbench during design, not in review, and is kept here because it changed
the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The pool is nearly empty and commit frees four registers into one
       picker bank. Admission counts them, but the pre-pick queue holds only
       one or two when RN1 pops, so a stale queue slot hands a live register
       to a second producer.
     - high
     - Admission promises only pre-picked registers not yet promised. The
       reserve rule stays on the total free count. Pickers are banked by
       register number modulo 4 with a queue of eight.
     - rks_free unit test (frees into one bank at exhaustion), top-level
       reserve case, conservation assertion
   * - DR-2
     - An uncheckpointed branch mispredicts while the thread's next group is
       in RN1 and DS. The DS group is killed before its ROB entries are
       written, so a walk from the RN1 tail frees stale registers or leaks
       the group's registers. A trap flush hits the same window.
     - high
     - A group killed in DS still writes its ROB entries, marked killed. The
       walk or flush starts in the next cycle from the tail assigned at RN1.
       A group killed in RN1 does not pop and returns its reservations.
     - rks_rob unit test, top-level directed case, conservation and
       no-double-free assertions
   * - DR-3
     - A younger checkpoint restore clears bits from an older checkpoint but
       leaves its allocation count. A later restore of the older one lowers
       occupancy by more than it frees, so occupancy wraps.
     - high
     - Whenever bits are cleared from a live checkpoint its count drops by
       the same number. An assertion checks count equals population.
     - rks_ckpt unit test with nested restores and a walk, count assertion
   * - DR-4
     - A load's hit or miss arrives in the cycle a consumer reads the
       scoreboard at DS or is woken by a broadcast carrying the load's slot.
       The consumer is written ready with a dead slot bit.
     - high
     - The cycle's clear and cancel masks apply to everything written or
       selected in that cycle. A slot is reused only after the cycle in which
       it was cleared.
     - Replay models (make model), rks_replay and rks_prf directed cases,
       miss-heavy top-level mixes
   * - DR-5
     - A divide, an ALU2 add and a multiply write ALU2's port in one cycle,
       or FP port 1's 20-cycle and 2-cycle results meet. One result is lost.
     - medium
     - Write-slot reservation per shared port, claimed at select.
     - rks_iq and rks_exu unit tests, one-write-per-port assertion
   * - DR-6
     - An mret has executed at the head when an interrupt is taken at that
       same uop, so mepc points at the mret and the handler loops.
     - high
     - No interrupt is taken while the head uop is a serializing uop.
     - rks_rob unit test, top-level interrupt programs
   * - DR-7
     - The mispredicting thread has many older uops waiting on a miss, so
       ICOUNT never picks it and its first correct-path rename comes from the
       starvation rule about fifteen cycles late.
     - high
     - A thread restored from a checkpoint wins the first pick in which its
       correct-path group is admissible.
     - rks_disp unit test, mispredict-latency target test
   * - DR-8
     - Admission, ICOUNT pick and the take from the decode slots come to
       about 3.0 ns against 2.5 ns, with a combinational take count.
     - high
     - Per-thread rename buffers under registered credits, needs computed on
       buffer write, a registered priority order, admission from flops, the
       pick as the last map-read mux level.
     - make synth timing of the RN0 path, mispredict-latency target test
   * - DR-9
     - Loads waiting for every older store to issue serialize a copy loop
       below one commit a cycle. ALU-only code cannot reach 3.5 commits a
       cycle on three ALUs.
     - high
     - Stores issue address and data parts separately and loads wait only for
       older store addresses. The 3.5 target is measured on integer work with
       loads and stores, with the ALU-only figure beside it.
     - Single-thread throughput test, store-to-load loop program against
       Spike
   * - DR-10
     - EX holds bypass, add, result select and the fan-out into the register
       file, about 2.6 ns, and the writeback trace is taken from late signals.
     - medium
     - The register file is written in WB from flops with a second bypass
       level, and the traces are driven from flops.
     - make synth timing of the EX-to-register-file path
   * - DR-11
     - A wrong-path FP uop returns its result at its fixed latency after its
       destination has been freed and reallocated.
     - high
     - Each FP uop in flight is tracked in a fixed-latency pipe that the
       squash kills, and results of killed uops are dropped.
     - rks_prf unit test, top-level FP test with mispredicts and traps
   * - DR-12
     - With a load issued every cycle, every result cycle carries a hit, so a
       fill waits without limit.
     - medium
     - The LSU raises fill-pending and the block issues no load while it is
       high.
     - ``fill_starve`` with a progress watchdog, and ``fill_pending_stream``
       with the fill-pending checks of the LSU model and the assertions
       ``a_fill_pending_gap`` and ``a_fill_free_slot``
   * - DR-13
     - At two threads, 48 registers and seven renamed registers per thread the
       free list never empties in the formal build, and a 256-cycle window puts
       the progress proof out of reach.
     - medium
     - The formal build renames 19 registers per thread (10 shared) and has a
       window of 8 to 64 cycles.
     - make formal
   * - R2-1
     - A checkpoint restore of a thread whose ROB walk is running frees the
       unwalked registers, and the walk then frees them again and overwrites
       the restored map.
     - high
     - A restore of a walking thread cancels the walk in the same cycle,
       including that cycle's frees and map writes. A trap turns the walk
       into a trap walk from its current position.
     - rks_rob unit test, conservation and no-double-free assertions
   * - R2-2
     - A trap squashes "all of the thread" in the LSU and drops a committed
       store that has not drained, or frees its SQ entry while it is still
       occupied.
     - high
     - A trap's LSU squash names the entry after the last released store, and
       only unreleased entries are freed.
     - rks_disp unit test, top-level trap test with stores waiting to drain
   * - R2-3
     - Two loads of one address in one thread return values in an order that
       the RVWMO model forbids, and the result port cannot report it.
     - medium
     - The LSU reports a memory-order violation naming the younger load, which
       is flushed and refetched when it reaches its ROB head.
     - rks_rob unit test, top-level directed violation case
   * - R2-4
     - A fence commits while the thread's released stores are still in the
       store queue, so younger loads pass them.
     - high
     - fence and fence.i retire only when every released store of the thread
       has drained.
     - rks_rob unit test, top-level fence test with slow drains
   * - R2-5
     - A mispredict of one thread and a trap of another fall in one cycle, but
       the LSU squash port carries one thread.
     - high
     - One squash a cycle. Mispredicts win, and a trap starts only in a cycle
       with no mispredict.
     - rks_rob unit test, one-squash-a-cycle assertion
   * - D-1
     - A thread's ROB partition is full and its youngest uop is a branch that
       mispredicts. The first killed entry is then the head, so the squash test
       kills the whole thread, the branch and its older uops included.
     - high
     - One entry of each partition is kept free at admission, so the entry
       after a mispredicting branch is never the head.
     - rks_rob unit test, assertion ``a_mispredict_not_at_head``, rks_disp
       unit test of the partition room

Review of the registered squash
-------------------------------

The squash was moved to a register formed in the resolution cycle, and units
stopped gating their outputs with it (see "Recovery and squash" in the
microarchitecture document). That change was reviewed in the same way, by a
reviewer given only the requirements and the microarchitecture document, who
worked concurrent mispredicts and traps, kills in every pipeline position,
restores during walks, drains and the recovery target through it. The rows
below are the faults shown.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - Two checkpoints of one thread are restored one after the other, the
       younger first. The document did not say that a restore clears its
       vector from the owner's older live checkpoints, so the older restore
       would free the younger one's registers a second time.
     - high
     - The design already clears the restored vector and count from every
       older live checkpoint of the owner. The document now says so.
     - rks_ckpt unit test (nested restores), assertion
       ``a_restore_held_by_older``
   * - R3-2
     - A restore, a trap or an older uncheckpointed mispredict meets a walk
       that is pending behind another thread's walk. The document gave the
       rules only for a running walk, so a stale pending walk could write
       live mappings or free live registers.
     - high
     - The rules apply to a pending walk too. A restore cancels it, a trap
       turns it into a trap walk from the tail to the head, and an older
       mispredict moves its stop point. The document now says so.
     - rks_rob unit test (restore, trap and older mispredict during a
       running walk). A walk pending behind another thread's walk is not
       counted as a case of its own there.
   * - R3-3
     - The RN1 group of the squashed thread pops the free list in the squash
       cycle. The free-list section still said that rks_free does not see
       squashes, so the popped registers would be in no free list, ROB entry
       or checkpoint.
     - high
     - rks_free takes the squash record and the RN1 thread, and drops the
       pop and the occupancy rise at the edge.
     - rks_free unit test (pop in a squash cycle), conservation assertion,
       top-level mispredict tests
   * - R3-4
     - In a register-bound mix the squashed thread's RN1 group holds the last
       pre-picked registers or queue entries. Limits and rooms read in the
       squash cycle still count that reservation, so another thread with a
       destination cannot rename in that cycle.
     - low
     - Fixed. rks_free registers each limit also without the promise of the
       cycle's pick (``int_limit_unpromised_o``, ``fp_limit_unpromised_o``),
       and rks_disp registers each queue room also without the pick. In a
       cycle in which the group at RN1 is discarded, admission reads that
       second set, so the squashed thread's reservation costs no other thread
       a rename cycle or a register. The set is chosen by the squash register
       against rks_disp's copy of the RN1 thread, two flops, which puts a
       2:1 mux and a 2-bit compare at the start of admission.
     - rks_free unit test (a directed pick beyond a limit lowered by a
       squashed RN1 group, and every limit against its model), rks_disp unit
       test (rooms and limits without the discarded group in its model),
       free list proof (a pick up to the limit without the promise while the
       RN1 group is squashed), ``recovery_rename_loss_regs`` (no cycle lost
       or undecided on seed 1, with the squashed thread's RN1 group holding
       registers in 17 squash cycles), covers ``c_squash_rn1_regs`` and
       ``c_squash_rn1_reuse``. The top-level testbench does not yet print
       how often ``c_squash_rn1_reuse`` is hit
   * - R3-5
     - A killed load's miss arrives in the squash cycle, its slot is cleared
       and reused by another thread's load in the next cycle, and a cancel
       for the old response would hit the new load. Separately, the walk's
       frees and map writes in a restore or trap cycle of the walking thread
       are gated by that squash, against the general rule as written.
     - medium
     - rks_replay does not match a response whose slot the squash cleared.
       The walk outputs are named exceptions, because the squash is
       rks_rob's own flop there.
     - rks_replay unit test, rks_rob unit test (restore during a walk)

Review of the queue reserve and the LQ/SQ wrap bits
---------------------------------------------------

The per-thread issue-queue reserve and the wrap bits of the LQ and SQ tails
were reviewed in the same way, from the requirements, the resource rules of
the microarchitecture document and the LSU section of the interface
document.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - A thread's LQ holds a missing load and a hit, and a mispredict drops
       one younger entry to which no load was issued. The interface said
       that ``lq_tail`` equal to the thread's own LQ tail drops every entry,
       but no port shows that tail, so an LSU that takes it from the issued
       loads drops the missing load and the thread hangs.
     - high
     - The interface now defines the drop from the thread's LQ head, which
       the LSU follows from the commit trace, and the SQ from its oldest
       unreleased entry. Carrying drop counts in ``lsu_squash_t`` would make
       the port self-contained and is listed in the README's known issues.
     - Top-level LSU model (drops by distance from the head), all top-level
       tests with mispredicts and traps
   * - R4-2
     - In the formal build the reserve is one entry, but the document
       promised two entries of every queue to every active thread.
     - low
     - The document now promises ``QUEUE_RESERVE`` entries (or the cap).
     - Document only

Review of the FP path
---------------------

The rules for FP uops at the two FP ports, the rounding mode, mstatus.FS, the
management build, NaN-boxing and fflags were reviewed from the requirements
and the FP sections of the interface and microarchitecture documents, with
cases worked through cycle by cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - fmv.x.w of a value that is not NaN-boxed. The interface said that the
       pipe treats such a single operand as the canonical NaN for fmv.x.w
       too, but the F extension moves bits 31:0 unchanged, so a model written
       from the document would disagree with Spike.
     - medium
     - The interface now says that fmv.x.w, like fsw, moves bits 31:0
       unchanged.
     - ``fp_special`` (improperly boxed singles through fmv.w.x and
       fmv.x.w), Spike comparison
   * - R5-2
     - An FP uop refused in RR lost its priority to the next uop on its port,
       because the waiting flag belonged to the port, and the ALU1 throttle
       frees no FP read port. Two threads with steady FMA and port 1 traffic
       could refuse another thread's uop on every presentation.
     - high
     - Each part carries a retry bit in its queue entry and in ``issue_t``.
       While a port has a refused part waiting, only refused parts are
       selected there, and ALU1 selects nothing while a memory or FP part
       waits. A part is refused at most ``RR_REFUSE_MAX`` times (7 in the
       full build), a bound found by reasoning, not proved.
     - Assertion ``a_read_port_wait_bounded``, rks_prf unit test (refusals
       counted per uop), rks_iq unit test
   * - R5-3
     - A refused FP divide or square root keeps the divider time it booked,
       so it cannot be selected again for 20 cycles.
     - low
     - Fixed by R7-1. A part refused its read ports at select books no write
       slot and no divider time, so it can be selected in the next cycle.
     - rks_iq unit test (model books only granted selects), rks_prf unit test
   * - R5-4
     - The document named compressed forms of flw and fsw, which RV64C does
       not have.
     - low
     - The interface names c.fld and c.fldsp only.
     - Decoder test (``rks_decode_test``)
   * - R5-5
     - An FP uop found illegal at DS (FS off or a reserved rounding mode)
       had no rule for its queue reservation. Without an entry it would never
       release its reservation, and repeated traps would use up the FP queue.
     - high
     - rks_iq writes no entry for such a uop and releases its reservation in
       the next cycle, as for a front-end exception.
     - rks_iq unit test (FP illegal drop), ``fp_trap`` (fifteen FS-off traps,
       then FP work), ``fp_trap_mix``
   * - R5-6
     - fflags was said to hold only the flags since the last write, and the
       rounding mode was said to be read in two different cycles.
     - low
     - The interface now says that fflags is the last written value ORed
       with later accruals, and gives one rule for the frm that a uop sees.
     - ``fp_special`` (fflags and fcsr read back)
   * - R5-7
     - A dependent FP uop waits the pipe latency plus four cycles, because
       its wakeup comes from the result at the write-back flop.
     - low
     - None. No FP throughput target is given. Listed in the README's known
       issues. The microarchitecture document gives the cycles from an FP
       uop's select to its dependent's earliest select (*L* + 5, or *L* + 6
       when the dependent's port holds no FP loan, see R8-3).
     - ``fp_dependent_latency`` (request-to-request distance of dependent FP
       uops at both ports)

Review of the steering and reserve rules
----------------------------------------

Steering by a thread's own queue rooms, the larger reserve after a cut and the
demotion of a thread with a branch in ALU0's register read were reviewed from
the requirements and the admission, thread select, issue queue and recovery
sections of the microarchitecture document.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - Two pointer chases hold six INT0 entries each behind their misses,
       and the two ALU threads have raised their reserve to four after a cut.
       Four entries are free, but each ALU thread's admission counts the
       other's deficit of four, so neither gets an entry until a miss
       returns. With the reserve of two the same state admits one of them.
     - high
     - A raise is granted like an admission. Steps that the thread's own
       entries cover are free, and the others go to the first asking thread
       in pick order only as far as the free entries after the pick exceed
       every thread's deficit. The assertion ``a_queue_reserve`` now counts
       the raised reserves.
     - rks_disp unit test (two threads held at the INT0 cap while two others
       ask for raises, each of which must keep renaming),
       ``a_queue_reserve``, ``fair_alu_chase``, ``fair_alu_deps``,
       ``review_queue_reserve`` (fails unless rks_disp counts a raised
       reserve meeting a full queue, cover ``c_queue_reserve_full``)
   * - R6-2
     - With INT0 and INT1 rooms of (1, 1 to 4) or (2, 2), steering by the
       thread's own rooms admits fewer uops than the rooms allow, and the
       uop left out raises the INT0 reserve although INT1 had room.
     - low
     - None. A steering table from both rooms needs the positions of the
       group's plain ALU uops, which come from the rename-buffer flops with
       the rooms, so the table would put a lookup ahead of admission on the
       RN0 path, or a cycle of delay on the needs. The case costs uops only
       while both integer rooms of the thread are below a group, and the
       raise it starts lasts at most ``SHORT_HOLD`` cycles. No target is
       missed by it.
     - None
   * - R6-3
     - A thread at its starvation limit is exempt from the demotion, so when
       its branch in ALU0 mispredicts, its wrong-path group wins the pick of
       the resolution cycle and another thread loses that rename cycle.
     - low
     - Fixed. The demotion now comes ahead of starvation, so a starved
       thread that is resolving is put last too. rks_alloc counts these
       demotions between the thread's picks and keeps a starved thread in
       place after ``IQ_SIZE`` of them. A thread that is not picked adds no
       INT0 entries, so the limit is never reached in operation, and it keeps
       the progress bound whatever ALU0's register read carries. The bound
       grew by ``IQ_SIZE`` to ``PROGRESS_BOUND`` (80 cycles past the
       suspension window, 68 in the formal build).
     - ``review_starved_recovery`` (no rename cycle lost or undecided in
       277 judged recoveries on seed 1, one mispredict of a starved thread in
       the cycle of its demotion), rks_alloc unit test (a victim resolving in
       every cycle still leads), cover ``c_starved_mispredict``
   * - R6-4
     - A restore mark takes the pick ahead of the demotion, so a restored
       thread whose older branch is resolving can win the pick with a group
       that is then discarded.
     - low
     - Fixed. rks_alloc registers the threads that it puts last for
       resolving (``resolving_o``) with the order, and a restore mark lifts
       a thread over the order only in a cycle in which it is not among
       them. That left a cost: when an older branch or jump resolved
       correctly in *R* + 3 and another thread could rename, the younger
       mispredict's first correct-path group was renamed in *R* + 5. rks_iq
       now holds ALU0's select of the restored thread's branches and jumps
       in its restore cycle *R* + 1, from ``restore_mask_o``, a flop of
       rks_ckpt, so none of them resolves in *R* + 3. The mask acts on the
       requests before the age-matrix select, so ALU0 takes the oldest other
       ready uop in that cycle. The management build's two late recoveries
       of ``recovery_rename_loss_two_pending`` on seed 1 were traced in the
       RTL. Both restores freed no register, because the wrong path had
       allocated none. In *R* + 3 (cycles 18,758 and 25,282) the free list
       held two registers and one, each either promised to the other
       thread's group picked in *R* + 2 or freed by a commit in *R* + 2,
       which admission counts from *R* + 4. The pool was empty rather than
       counted late, so the recoveries renamed in *R* + 5 and *R* + 6. The
       Interface page now states that the four-cycle bound applies when a
       register is free for the first correct-path uop in *R* + 3, and the
       test sets other late recoveries aside and counts them.
     - ``recovery_older_jump`` in both builds (full build on seed 1: 276
       recoveries, all renamed in *R* + 4, 26 with an older jump resolving
       in *R* + 4 and none in *R* + 3; management build: 272, 92 and none),
       ``recovery_rename_loss_two_pending`` (older redirect four or more
       cycles after the younger one in 310 judged recoveries of the full
       build and 876 of the management build, none lost, and none with the
       restore mark still pending, which is listed in the README's known
       issues), rks_iq unit test
       (a restore holding a branch, a JAL and a JALR while ALU0 selects
       another thread's uop or an older ALU uop of the same thread, and
       restores under random traffic against its model), rks_ckpt unit test
       (the mask against every restore, and mispredicting branches that the
       squash kills), rks_disp unit test (a restored thread resolving in its
       first admissible cycle is held back and wins the next one), rks_alloc
       unit test (``resolving_o`` against its model), assertions
       ``a_pick_resolving_last`` and ``a_restore_mask``
   * - R6-5
     - The larger reserve stays raised through a squash, a walk or a block
       behind a serializing uop, and a wrong-path group in the squash cycle
       can raise it.
     - low
     - Partly fixed. While the thread cannot rename (its squash cycle, a
       walk or a block behind a serializing uop) a cut does not renew the
       request and no step is granted, so the wrong-path group of the squash
       cycle raises no reserve and a raise outlives the event by at most
       ``SHORT_HOLD`` (16) cycles. Suspension and a drain end it at once.
       Ending it at once on every event was tried and cut ``fair_alu_deps``
       from 55.0% to 43.0%, because the ALU thread's CSR read blocks it every
       512 uops and it then resumes without its entries.
     - rks_disp unit test (squashes, walks, serializing blocks and
       suspensions against its model)
   * - R6-6
     - In the formal build both reserves are one entry and formal runs two
       threads, so no check exercises the larger reserve.
     - low
     - Not in formal, because the formal build's queues of four leave no
       room for a larger reserve. The rks_disp unit bench now checks every
       raise step, granted or refused, against its model, and
       ``a_queue_reserve`` with the raised reserves runs in every simulation.
     - rks_disp unit test, ``fair_alu_deps``
   * - R6-7
     - ``a_progress`` covers only threads with an admissible head group and
       uses the largest window, so it cannot see the stall of R6-1 and does
       not state the requirement's bound of one window plus a stated bound.
     - medium
     - Fixed in simulation. ``a_progress`` now counts every active thread
       with a head uop whose own needs can be met (ROB partition, LQ, SQ,
       queue cap, and room or a holding below the reserve for integer
       registers and its queue), outside drains, the first cycle of a new
       active set, walks, serializing blocks and its squash cycle. It leaves
       out suspended cycles and compares the rest with ``PROGRESS_BOUND``,
       and ``a_susp_length`` in rks_alloc checks that a suspension lasts the
       window in which it was decided.
       FP registers count only with room, because rks_disp does not see the
       FP occupancy. The formal progress job keeps the narrower
       ``a_progress_admissible`` (admissible head group, ``WINDOW_MAX +
       PROGRESS_BOUND``), because its harness drives the register limits and
       queue releases freely.
     - ``a_progress`` in every simulation, ``a_progress_admissible`` and
       ``a_susp_length`` in the formal progress job (bounded, depth 136),
       the top-level progress check
   * - R6-8
     - The starvation exception is worded in three ways (reaching the limit
       in that cycle or being at it, and leading with ICOUNT on or always).
     - low
     - The microarchitecture document gives one rule. A thread is starved
       when its count is 16, or is 15 and it is eligible in that cycle. With
       ICOUNT enabled it then leads the order unless it is picked in that
       cycle, and with ICOUNT enabled or not it is never put last for
       resolving. The RTL and the rks_alloc unit model already follow it.
     - rks_alloc unit test

Read-port arbitration at select
-------------------------------

The read-port arbitration was moved from RR into the select stage of rks_iq
after a unit synthesis of rks_prf failed its timing. The first row is that
failure. The others are weaknesses of the new rule that can be shown from the
microarchitecture document.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7-1
     - rks_prf synthesized alone at full size missed setup by 4,565 ps
       (management build 1,062 ps). The path ran from the issue register
       through the bypass compares, the idle-port count, the four-step
       arbitration and the read-port assignment into the register-file read
       mux and its flops, and through ``rr_refuse_o`` back into the part
       state and release counts of rks_iq.
     - high
     - rks_iq arbitrates at select, from each selected part's read needs,
       and writes the read port of every source into the issue register.
       rks_prf reads the ports it is given and refuses nothing, so the
       register-file read starts from issue-register fields.
     - rks_iq and rks_prf unit tests, assertions ``ReadPortGiven`` and
       ``a_read_port_wait_bounded``, unit synthesis of rks_prf (the
       arbitration path is gone, +1,188 ps flop to flop; the worst path
       left is the DS ready read, -907 ps in the unit run, a pass-through
       path)
   * - R7-2
     - A source made ready at DS from the scoreboard, whose producer woke it
       in the cycle before DS, is on bypass level 2 when its uop is selected
       in the next cycle. rks_iq cannot tell and gives it a port. If it is an
       ALU source, its port is counted busy, and a load selected in that
       cycle can be refused although RR would have left the port idle.
     - low
     - None. The rule stays conservative so that no ALU port is given away
       that its uop reads. A scoreboard bit for a wakeup in the previous
       cycle would remove the case.
     - ``alumem_target`` (single-thread target)
   * - R7-3
     - The arbitration now follows the age-matrix selects of all four queues
       in the select cycle, and its grant feeds the part state, the issue
       register, the load wakeup pipe, FP port 1's write slots and the
       release count, which lengthens the select path of rks_iq.
     - high
     - The order of the refused parts comes from flops, the retry bit of a
       port's select is a flop, and the grant enters the release count and
       the retry flops through one AND-OR. The unit synthesis
       of rks_iq at full size shows that the cycle does not hold: the worst
       flop-to-flop path misses by 3,681 ps, from the FP divider count
       through the INT0 select and the port counts of the arbitration to the
       part state of the FP queue (management build: 176 ps). The grants
       are now formed from flops a cycle ahead, see R8-1.
     - Unit synthesis of rks_iq

Commit path
-----------

The partitions, the retire counters, the head-window rows and the store counts
were moved off the commit select after unit syntheses of rks_rob failed their
timing. R9-2 and R9-3 are cases worked through for the second fix.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R9-1
     - rks_rob synthesized alone at full size missed setup by 867 ps flop to
       flop (management build: 688 ps, on the CSR access path, which passes
       through the unit). The path ran from the active-thread flops through
       the partition decode, the head-window reads, the offers and the
       commit select into the retire count and minstret. A fix that moves
       minstret off this path must keep every read exact. A read of minstret
       or instret in the cycle after the thread retired up to four uops must
       count them, and a write of minstret must lose no later retirement.
     - high
     - The partitions are held in flops that load at the repartition. Each
       thread's CSR file registers its retire count, and minstret adds it one
       cycle later. A read of minstret or instret returns minstret plus the
       pending count. A CSR write replaces both, and it never meets a
       retirement of its thread, because a CSR uop runs at the head. The
       commit select forms the first slot of every thread at once, and the
       retire count selects the precomputed head, count and release last.
       The unit synthesis at full size showed that this was not enough. The
       worst flop-to-flop path missed by 312 ps, from the partition flops
       through the head-window reads, the commit select and the store release
       count into the outstanding-store count, and the read of minstret plus
       the pending count left the unit 780 ps late for its half of the cycle
       at ``csr_rsp_o``. The bank rows of each head window are now held in
       flops that load with the head, so the window read starts at the row
       muxes. The store count, FP flags and FP write of every prefix of the
       head window are formed beside the commit select, and the retire count
       picks one, as it picks the outstanding-store count. The upper bits of
       minstret plus one are kept in flops, so the pending count adds into the
       low three bits and its carry only selects the upper bits. The unit
       synthesis at full size now meets flop to flop by 232 ps (commit
       records), and every output that starts at a flop meets its half of
       the cycle (worst ``walk_o``, +214 ps). The only failing paths, 65
       endpoints of ``csr_rsp_o`` at -716 ps, run from ``csr_req_i`` through
       the CSR read with no flop. The port budgets of a unit run leave such
       a path -100 ps, so it is timed end to end in the linked run.
     - rks_rob unit test (minstret and instret read in the cycle after a
       four-wide retirement of the thread), assertions ``a_part_matches``
       and ``a_csr_write_no_retire``, top-level ``trap_alone``,
       ``irq_alone``, ``park_unpark``, ``ckpt_exceptions`` and ``mix_two``
       in both builds, ``mix_four``, ``walk_mispredicts``, ``susp_corner``
       and ``fair_alu_chase``, unit synthesis of rks_rob in both builds
       (management build: +761 ps flop to flop, +241 ps at the outputs that
       start at a flop, -659 ps on the same pass-through). The top-level
       model takes counter reads from the block, so the top-level tests
       cover the commit path but not the counter values.
   * - R9-2
     - A write of minstret in cycle *T*, then a retirement of the thread in
       *T* + 1 whose pending count carries out of the low bits in *T* + 2.
       If the kept increment of the upper bits still belonged to the old
       value, the read and the next value in *T* + 2 would take the old upper
       bits plus one.
     - high
     - The increment is formed every cycle from the sum that minstret reads
       as, not from the written value, so it is right again from *T* + 2. In
       *T* + 1 it is stale but never selected, because the pending count is
       zero when no retirement meets the write.
     - rks_rob unit test (random minstret writes followed by retirements,
       reads in the cycle after a four-wide retirement), assertions
       ``a_csr_write_no_retire`` and ``a_instret_high_inc``
   * - R9-3
     - The store count taken as a prefix of the head window in a cycle with
       a trap in slot 0. An exception or interrupt slot carries the head's
       ROB id, and an mret or fence.i retires the head itself, so a count of
       the first *n* entries could differ from the stores in the commit
       records.
     - medium
     - The trap thread retires nothing else in the cycle of its trap. Its
       retire count is zero for an exception or interrupt and one for an
       mret or fence.i, which is not a store, so the prefix matches the
       records in both cases. The FP flags and FP write follow the same
       rule.
     - rks_rob unit test (exceptions, interrupts, mret and fence.i among
       stores), assertions ``a_trap_retire_alone`` and ``a_store_prefix``, top-level
       ``trap_alone``, ``fp_trap_alone`` and ``release_backpressure``

Read ports lent one cycle ahead
-------------------------------

The read-port arbitration at select (R7-3) was replaced by loans that
``rks_iq_read`` decides one cycle ahead from flops. The first row is the
timing failure that led to it. The other rows were found by a review of the
new rule in the microarchitecture document, worked through with concrete
cases.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R8-1
     - rks_iq synthesized alone at full size missed setup by 3,681 ps flop
       to flop (management build 176 ps). The path ran from the FP divider
       count through the INT0 age-matrix select and the port counts of the
       arbitration into the part state of the FP queue (R7-3).
     - high
     - The load, store and FP ports use read ports that were lent to them in
       the cycle before, from the previous cycle's requests, and an ALU uop
       that needs a lent port is not selected. Each select gates its requests
       by the registered loans, so the select is the grant, and the path from
       the select to the issue register, part state, pipes and release count
       is one age-matrix select plus a few levels. A part is passed over at
       most ``RR_REFUSE_MAX`` cycles in a row and an ALU uop at most two.
     - Unit synthesis of rks_iq, flop to flop: +241 ps at full size and
       +289 ps in the management build (R8-7), assertions
       ``a_read_port_wait_bounded`` and ``a_alu_lend_wait_bounded``, rks_iq
       and rks_prf unit tests
   * - R8-2
     - ALU uop A is selected on ALU2 in *n* − 1 and wakes B on ALU1, whose
       other source is in the register file. No ALU1 uop requests in
       *n* − 1, and a load of another thread requests in *n* − 1 and is
       selected then. The decision in *n* − 1 still sees the load's demand and
       lends it port 3 as not busy. In *n*, B needs port 3 and is not
       selected, the load port selects nothing, and the port stays idle. B
       misses its back-to-back select whenever a borrowing port had demand in
       the cycle before.
     - medium
     - Partly fixed. The free ports are numbered idle ones first, an idle
       port being one that no waiting entry and no uop at DS of its ALU port
       reads (a mask from the queue entries and the DS slots, not from ready
       bits). In the case, port 3 is not idle, because B waits in INT0, so
       the load gets an idle port when one exists. A part selected in
       *n* − 1 still adds its demand, because leaving it out would put the
       age-matrix select in front of the loan decision.
     - rks_iq unit test (idle masks, default loans and ``first_q`` checked
       against the loan model through every select's read ports),
       ``alumem_target`` (3.598 commits a cycle before the change, 3.951
       after; management build 2.386, 2.647), ``alu_alone`` (2.717 before
       and after, management build 2.913). ``fair_alu_chase`` (68.8% before)
       and ``fair_alu_deps`` (54.8% before) were not yet rerun when this row
       was written
   * - R8-3
     - A part that becomes ready in *n* − 1 adds no demand to the decision of
       *n* − 1, so unless another part of its port was waiting, it is passed
       over in *n* and selected in *n* + 1 at the earliest. A load written at
       DS in *d* with its base in the register file is selected in *d* + 2,
       not *d* + 1. An FP uop whose source is the result of an FP uop
       selected in *n* with latency *L* is selected in *n* + *L* + 6 when no
       other part of its port waits, although all four FP read ports are
       idle, because a port that no demand takes is not lent.
     - medium
     - Partly fixed. FP read ports that no demand takes are lent by default,
       alternately to FP0 and FP1 (all to FP1 when FP0's own demand took
       three), so an FP consumer with at most two FP sources is selected in
       *n* + *L* + 5 when nothing else reads FP registers. Idle integer ports
       left over after the whole demand are lent by default, one to each
       borrowing port in the order load, store, FP1, FP0, so a load or
       integer part that becomes ready in *n* − 1 fits in *n* when an idle
       port is left. No ALU uop can request an idle port in *n*. A fused
       multiply-add still waits until *n* + *L* + 6, and a part finds no
       default port while the ALU ports have waiting entries or DS uops that
       read their ports. The demand still does not count parts made ready
       by this cycle's wakeups or DS writes, because that would put the late
       ready bits in front of the loan flops.
     - ``alumem_target`` (above), rks_iq unit test (FP and integer loans
       checked against the loan model in every cycle).
       ``fp_dependent_latency`` and ``fp_kernels_alone`` (0.422 commits a
       cycle before) were not yet rerun when this row was written
   * - R8-4
     - Both estimates come from the requests of *n* − 1, so a part that does
       not request in *n* − 1 adds no demand and makes no port busy. An ALU2
       uop of thread 0 with both sources in the register file is refused its
       write slot in two of every three cycles by the multiply chains of
       threads 1 and 2, so it requests only in cycles *c* ≡ 1 (mod 3). The
       load and store ports of thread 3 always have demand, so port 5 is lent
       as not busy for every such *c*, and the uop is never selected. Thread
       0 stops renaming. In the same way, with ``fill_pending_i`` high in
       every other cycle, the load port gets its loan only for the cycles in
       which no load may be selected.
     - high
     - Fixed. Both estimates are taken from entries that are ready and not
       killed, ignoring the write-slot, fill-pending and divider gates, so a
       gated part still adds its demand and keeps its ALU ports busy. Each
       ALU port has a hold flop, set when a requesting uop of it needs a lent
       port and cleared when the port selects or has no ready uop that needs
       a port. A held ALU port lends neither of its ports, so the ALU2 uop of
       the case is passed over at most twice before it is selected.
     - rks_iq unit test (hold flops compared with the loan model in every
       cycle, assertions ``a_alu_lend_wait_bounded`` and
       ``a_read_port_wait_bounded``). Its directed case of an ALU2 uop gated
       by two multiply chains beside loads and stores checks at most two
       pass-overs for a lent port. The uop is passed over for a lent port 0
       times there, so the case does not reach the read-port starvation
       itself.
   * - R8-5
     - Threads 1, 2 and 3 each run a dependent multiply chain and select on
       ALU2 in cycles ≡ 0, 1 and 2 (mod 3). Each multiply claims the WB slot
       that a single-cycle ALU2 uop selected two cycles later needs, so a
       single-cycle ALU2 uop of thread 0 never requests, whatever the read
       ports do, and thread 0 stops renaming. This does not depend on the
       read-port rule.
     - high
     - Fixed. An earlier hold of multiplies alone (flop ``mul_hold_q``)
       bounded this wait but broke the bound of two pass-overs of an ALU uop
       for a lent port, because the two rules were written apart. They are
       now one rule (Microarchitecture, Shared ports and wait bounds). After
       a cycle in which a ready single-cycle ALU2 uop was not selected,
       ``short_wait_q`` stops multiplies and ALU2 lends no read port, and
       ALU2's busy ports are never lent, so an ALU2 uop loses a read port
       only in its first ready cycle. Every kind of part has a stated bound
       (single-cycle ALU2 uop 4, multiply 12, divide 66, load, FP and
       borrowing parts from ``RR_REFUSE_MAX``), which rks_iq_queue asserts.
     - rks_iq unit test: the case with three chains reaches RR 5 cycles
       after DS (bound 6), and in random traffic the oldest ready
       single-cycle ALU2 uop went unselected at most 3 cycles in a row
       (bound 4) and a multiply 2 (bound 12), and a divide overtaken by a
       younger one in its first ready cycle waited 66 (bound 66), with
       ``short_wait_q`` compared with the model in every cycle and
       ``a_ready_wait_bounded``, ``a_short_wait_bounded`` and
       ``a_alu_lend_wait_bounded`` on. Top-level ``review_mul_chains`` in
       both builds (longest commit gap of the ALU thread 10 cycles, management
       build 9, bound 80) and ``walk_mispredicts``
   * - R8-6
     - The pipeline model of the replay rules still allows one RR refusal per
       load, which no longer happens, and does not delay a load's select by
       pass-overs. The constant ``RR_REFUSE_MAX`` keeps the name of the
       removed refusal.
     - low
     - None in this change. The model is outside rks_iq, and ``rks_pkg`` is
       being changed elsewhere, so the constant keeps its name and its value
       (the number of borrowing ports).
     - None
   * - R8-7
     - rks_iq synthesized alone at full size still misses setup by 358 ps
       flop to flop. The path runs from the FP divider count through FP
       port 1's write-slot gate, the FP queue's requests and demand, and the
       loan decision, about 35 levels that serve the borrowing ports one after
       the other, into the loan flops. The management build meets by 295 ps.
       The worst paths overall start at ``ld_cancel_i`` and run through the
       requests into the loan flops (−1,447 ps) and through the select to
       ``wakeup_o`` (−1,446 ps, management build −1,366 ps), against the SDC's
       port budgets.
     - high
     - Every borrowing port's loan is formed at once. The first port with a
       demand from ``first_q`` ranks first, and each port gets the slice of
       the free ports that starts at the demand ranked ahead of it, whole or
       not at all. The demand sums for every port that can rank first are
       formed beside the search for the first port. The demand no longer
       passes through the write-slot, fill and divider gates.
     - Unit synthesis of rks_iq. Flop to flop +241 ps at full size (FP
       divider count to the memory queue's load-dependency vectors) and
       +289 ps in the management build. The loan flops meet by 475 ps from
       flops and miss by 747 ps from ``ld_cancel_i`` against the SDC's input
       budget. The worst paths overall run from ``ld_cancel_i`` (management
       build ``ld_clear_i``) to ``wakeup_o``, −1,358 ps (management build
       −1,354 ps), against the port budgets.
   * - R8-8
     - ``make synth`` at full size, with the units linked at ``rks_top``,
       missed setup by 484 ps (management build 388 ps). Every one of the
       ten worst paths ran from ``ld_fill_pending_i``, which the SDC gives
       40% of the cycle, through the load gate of the requests. Synthesis
       cannot tell that INT0, INT1 and FP hold no load, so the input also
       entered their requests and ALU selects, and through ``wakeup_o`` it
       reached the load-dependency vectors of all four queues and the ready
       bits and vectors of rks_prf.
     - high
     - Fixed, with the bound of the LSU load port unchanged (``ld_valid_o``
       low in *c* + 3 at the latest). The requests no longer read the
       input. The memory queue clears the load port's grant after the
       age-matrix select, which selects nothing in that cycle, exactly as
       before. The other queues do not read it. A flop on the input would
       have moved the bound to *c* + 4.
     - Unit synthesis of rks_iq: from ``fill_pending_i`` +154 ps at full
       size (management build +226 ps) against the unit input budget, into
       the release count, with no path to ``wakeup_o`` or to any queue's
       ready bits and vectors. Linked with
       the rks_prf netlist of the last ``make synth``, the input meets by
       404 ps, it has no path into rks_prf, and the ready bits and vectors
       of rks_prf meet by 432 ps. Top-level ``fill_starve`` in both builds,
       whose LSU model checks the *c* + 3 bound, rks_iq unit test
       (fill-pending in random traffic, against the unit model)
   * - R8-9
     - After R8-8 and the R8-5 multiply hold (since taken out), rks_iq
       synthesized alone at full size meets
       setup by 175 ps flop to flop, 66 ps less than before (management
       build +240 ps, 49 ps less, from the divider count). The path runs
       from the FP divider count through FP port 1's write-slot gate into
       the requests and select of INT1, then through ``wakeup_o`` into
       INT1's load-dependency vectors. Every queue decodes the gates of
       every port from the entry's port field, so synthesis keeps gates that
       a queue can never use. The worst path from flops to ``wakeup_o``
       leaves the unit 243 ps late for its half of the cycle.
     - low
     - Fixed. Each queue decodes only the write-slot gates of its own ports,
       chosen by its parameters: INT1 the ALU2 gates and the FP queue FP
       port 1's, so the FP divider count reaches only the FP queue.
     - Unit synthesis of rks_iq at full size, started on the final RTL and
       not finished when this row was written

Review of the ALU2 write-slot and loan rule
-------------------------------------------

The rule of R8-5 was reviewed by a reviewer given only the requirements and
the microarchitecture document, who worked through it three multiply chains
at every phase, chains beside a divide, chains beside a uop that needs a lent
port, all three ALU ports needing lent ports, and squashes and load-miss
cancels at and after the hold. Those cases held the bounds. The rows below
are the faults shown.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R10-1
     - An ALU1 uop U is passed over for a lent port in three cycles in a
       row, against a bound of two. A younger ALU1 uop that needs no port is
       selected in each of those cycles, and ``hold_q`` was set only when
       the port selected nothing, so the victim pointer comes back to ALU1
       while ALU0 is held.
     - high
     - Fixed. ``hold_q[a]`` is set after every cycle in which a requesting
       uop of ALU port *a*, not killed in that cycle, needs a lent port,
       whether or not the port selects another uop, and is clear after any
       other cycle. The uop fits in the second cycle after its first
       pass-over.
     - rks_iq unit test (hold flops compared with the loan model in every
       cycle, ``a_alu_lend_wait_bounded`` and the model's count of the
       oldest ready ALU uop, at most 2 seen)
   * - R10-2
     - A load waits six cycles against a bound of ``RR_REFUSE_MAX`` (4). Its
       port ranks first in a decision in which ALU0 and ALU1 are both held,
       gets no integer port, and ``first_q`` moves on. Store parts and FP1
       parts with integer sources are exposed the same way.
     - high
     - Fixed. A first port that gets none of its integer demand because
       ALU0 and ALU1 are held keeps its rank. Both holds end two decisions
       later at the latest, so such decisions come at most two in a row, and
       the wait bounds of the borrowing parts do not count the cycles whose
       loans they decided. ``a_ready_wait_bounded`` pauses its count in
       those cycles.
     - rks_iq unit test (``a_ready_wait_bounded``, the loan model's
       ``first_q`` checked through every loan)
   * - R10-3
     - Every integer read port is busy and the store, FP0 and FP1 ports
       always have demand, so the load port holds a loan only in every
       fourth cycle. If the LSU raises ``ld_fill_pending_i`` exactly in those
       cycles, which the interface allows, a ready load is never selected,
       and the bound of the load, which starts its count again in every
       cycle with the input high, never fires.
     - medium
     - Fixed. The flag ``keep_q`` is set after a cycle in which the load
       port's select found a fitting load and fill-pending refused it, and
       cleared when a load is selected or the port has no demand. While it
       is set the load port ranks first and ``first_q`` stays, so the load
       holds a fitting loan in every cycle from two cycles after the refusal
       and is selected in the first of them with the input low. The load's
       bound becomes ``RR_REFUSE_MAX`` + 1 and no longer starts again with
       the input high; it skips only the cycles in which the load fits and
       is refused. The store and FP ports wait behind the kept load port for
       as long as the LSU holds the input with a load waiting, which the
       Interface page now states, and their bounds skip those decisions.
       The rank, the end of the flag and the bounds of the other ports were
       changed again by R13-1 to R13-3.
     - rks_iq unit test, directed case of fill-pending raised in every cycle
       in which the load port holds a loan beside busy ports and constant
       store and FP demand. Run on a copy of the RTL before the fix with the
       new count added, it stops when ``a_ready_wait_bounded`` fires for a
       load in the memory queue. After the fix its four loads reach RR at
       most 7 cycles after DS, with the model's load wait at most 3 cycles
       in the whole bench (bound 5). Top-level ``fill_pending_stream``
   * - R10-4
     - Wording that allowed two readings or was stale: the victim pointer's
       move, the bypass level of a source woken in *n* − 2, whether a part
       held in a load shadow is ready, whether a killed uop sets a hold, the
       divider's busy cycles given twice with different ends, the cycle of
       the empty load issue, the interface row on ALU2's write port, and a
       claim that the oldest single-cycle ALU2 uop is selected in *c* + 1
       or *c* + 2 (a case gives *c* + 4, within the bound of four).
     - medium
     - Reworded in the microarchitecture and interface documents. The RTL
       already followed the readings now written.
     - None (documents)

   * - R10-5
     - An FP divide E is the oldest ready FP divide, ready while the FP
       divider is busy. In the cycle the divider frees, E does not fit the
       FP read ports lent to FP port 1, and a younger FP divide that needs one
       port fewer fits and is selected, so the divider is busy again for
       ``FPDIV_LATENCY`` cycles. E waited 24 cycles against the bound of 23,
       and nothing bounded how often it could happen. Found by
       ``a_ready_wait_bounded`` in top-level ``fp_mispredict``.
     - high
     - Fixed. Only the oldest ready FP divide or square root of the FP queue
       requests, so the divider, once free, waits for it.
     - ``fp_mispredict`` (full build), rks_iq unit test with the same rule in
       its model, assertion ``a_ready_wait_bounded``

Load masks kept out of the select
---------------------------------

The linked timing of ``make synth`` met setup with too little margin for the
wire delay that layout adds. The row below is that timing failure and the
change that followed it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R11-1
     - The linked full build met setup by 49.5 ps (management build
       173.2 ps) against an allowance of 250 ps for wire delay. The worst
       path ran from the miss flop of rks_replay through ``ld_cancel_o``
       into every source of every queue entry, through the requests, the
       age-matrix select and ``wakeup_o``, and then through each consumer's
       check of the wakeup's vector against the cancel into the DS ready
       bits and the load-dependency vectors. rks_iq alone at full size
       missed its input budget from ``ld_cancel_i`` by 867 ps and from
       ``ld_clear_i`` by 840 ps, so the clear was nearly as late.
     - high
     - rks_replay drives both masks straight from flops. The requests read
       neither mask: a part that needs an empty vector requests when its
       only bits belong to the slot that resolves in the cycle, which rks_iq
       follows from its own allocation three cycles before. A part selected
       with a bit that the cycle does not clear, or a single-cycle ALU uop or
       multiply with a cancelled bit, is dropped behind the select and sends
       no wakeup. No wakeup then carries a bit of its cycle's masks, so the
       queues and the DS ready bits take its vector unmasked, and the
       vectors of late wakeups are not read.
     - rks_iq unit test (directed cases of a consumer selected in the cancel
       cycle and of a JALR selected in its load's resolution cycle on a hit
       and on a miss, and random traffic against the unit model),
       rks_replay unit test, top-level replay tests, assertions
       ``a_resolving_slot_resolves`` and ``a_wake_vec_cleared``. Unit
       synthesis of rks_iq at full size: flop to flop +274.7 ps (before
       +203.0 ps), from ``ld_cancel_i`` −276.7 ps and from ``ld_clear_i``
       −326.1 ps into the vectors against the input budget (before
       −867.3 ps and −840.4 ps), and from flops to ``wakeup_o`` −419.2 ps
       (before −250.5 ps), because the ALU2 payload mux of the INT1 part is
       mapped deeper. Management build: flop to flop +451.4 ps (before
       +303.0 ps), from ``ld_cancel_i`` −180.7 ps into the release counts
       (before −824.4 ps into the vectors), from flops to ``wakeup_o``
       −215.4 ps (before −182.8 ps). rks_replay alone: +733.3 ps (before
       +739.1 ps). Linked with the other units' netlists from a
       ``make synth`` of the revision before the change, the full build
       meets setup by 89.5 ps. Its ten worst
       paths run from the squash register of rks_rob into the rename
       buffers of rks_rename, and none passes through rks_iq or rks_replay,
       so the 250 ps allowance is still not met. The management build was
       not linked

Squash mask and head banks
--------------------------

The linked timing of ``make synth`` met setup at 400 MHz in the full build,
but with less than 250 ps of slack beyond the SDC's setup uncertainty on
paths that start at flops of rks_rob. That margin is kept for wire delay
before layout. The rows below are those paths.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R11-2
     - The RN0 pick path met by only 87.4 ps in the linked full build, the
       worst path of the design, with 89 endpoints under 250 ps. It ran from
       a bit of the squash register in rks_rob through about 500 ps of its
       buffer tree, because the broadcast reaches every unit, then through
       the compare of the squash thread with every thread in rks_disp, the
       pick, and the compare of ``pick_o.tid`` in rks_rename into the rename
       buffers (``head_valid_q``, ``count_o``, ``head_need_o``).
     - medium
     - rks_rob registers ``squash_thread_o`` beside the squash register, a
       per-thread mask with the meaning of ``squash_o.valid`` and
       ``squash_o.tid``, on flops of its own. rks_disp reads it for the pick
       and for the return of its RN1 copy. rks_disp drives the one-hot pick
       as ``pick_thread_o``, which rks_rename uses to take the group. The
       mask flops hold the inverse, because the true form equals the
       redirect valid bits and synthesis would merge the two registers.
       The path from the squash register into the read-port loans of rks_iq
       (244.6 ps before) is left as it was, because the mask would help it
       only through a change to rks_iq.
     - rks_disp, rks_rename and rks_rob unit tests, which check the new
       ports against the model, assertions ``a_squash_thread`` and
       ``a_pick_thread``, top-level ``walk_mispredicts`` and ``mix_four``
       (full build) and the ``recovery`` tests in both builds. Linked timing
       of the full build with the unit netlists of rks_rob, rks_disp,
       rks_rename and ``rks_top`` from this change and those of main for
       the other units: setup meets by 126.7 ps, on paths from rks_replay
       into rks_iq, and no endpoint under 250 ps starts or ends in rks_rob,
       rks_disp or rks_rename. The worst path through the pick meets by
       496.1 ps (from the active-thread flops of rks_rob), the worst from
       the mask by 703.4 ps. The path into the loans of rks_iq meets by
       252.4 ps. The mask flops stay separate cells in the rks_rob
       netlist of both builds. Alone, rks_disp's pass-through from
       ``squash_thread_i`` to ``pick_thread_o`` is 1,159 ps late for its two
       port budgets (``squash_i`` to ``pick_o`` was 913 ps late on main),
       because the pick also loads the counters ahead of the port. The
       management build's units were synthesized alone but not linked.
   * - R11-3
     - Within rks_rob alone, 29 commit-record endpoints met by 232 ps, from
       the head register through about 340 ps of its buffer tree and the
       bank rotation of the head windows into the offers, the commit select
       and the commit records. The copy of the head that drives ``head_o``
       had been merged with the head register by synthesis, so the head
       carried every load of both.
     - low
     - Each thread's first bank is held one-hot in flops that load with the
       head, and the window rotates the banks with an AND-OR on it. The
       head register no longer selects the windows. The one-hot form also
       keeps synthesis from merging these flops with the head. ``head_o``
       still shares the head register.
     - rks_rob unit test, assertions ``a_head_bank`` and
       ``a_read_bank_onehot``, the top-level tests of R11-2. Unit synthesis
       of rks_rob at full size meets flop to flop by 276.9 ps, the same in
       the linked run. The worst path still starts at the head register,
       which synthesis merged with the bank-3 row flops of the window
       because those always hold the head's row, and ends at the commit
       records. The management build's unit synthesis is unchanged on its
       CSR pass-through (-663.1 ps against the port budgets, -659.0 ps on
       main).

Squash, fill-pending and ROB head kept out of deep cones
--------------------------------------------------------

The linked timing of ``make synth`` met setup in the full build by 91.3 ps,
short of the 250 ps kept for wire delay beyond the SDC's setup uncertainty.
Every path under 250 ps ended in rks_iq. The rows below are those paths and
the change that followed them. The figures come from a link of the rks_iq
netlist of each revision with the same netlists of the other units, taken
from one ``make synth`` of main.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R12-1
     - The squash register of rks_rob reached the read-port loan flops of
       rks_iq with 91.3 to 160.7 ps to spare. The squash entered every
       entry's kill compare in front of the demand and busy estimates, and
       from there the whole loan decision.
     - medium
     - The estimates count the parts that the squash of their cycle kills.
       Those entries leave at the edge, so a loan made for them stays idle
       for one cycle unless another part of the port fits it. The hold flops
       still leave killed uops out, through a shallow cone.
     - rks_iq unit test (loans, holds and ``first_q`` compared with the loan
       model, which counts killed parts, in every cycle). Linked, the loan
       flops meet by 618.6 ps (96.4 ps with the rks_iq netlist of main)
   * - R12-2
     - ``ld_fill_pending_i`` reached the release counts of rks_iq with
       99.3 ps to spare, through the load grant, the part states, each
       entry's leave flag and the count of leaving entries per thread.
     - medium
     - Entries that leave without a select are counted from their part
       states alone, because an entry whose parts are done or held never
       requests. Selected entries are counted from the age-matrix select,
       and the load port's entry is added last behind a gate by the input.
       The input also feeds the flag of R10-3 through one multiplexer. The
       rule of the load port (empty by *c* + 3) is unchanged.
     - rks_iq unit test (``iq_release_o`` compared with the model in every
       cycle). Linked, the worst path from the input meets by 686.9 ps (into
       the issue register) and the release counts by 508.1 ps (from the
       squash register). With the rks_iq netlist of main the input met by
       99.3 ps, into the release counts
   * - R12-3
     - With R12-1 and R12-2 the linked full build met by 214.2 ps. Every
       path under 250 ps ran from the head register of rks_rob through each
       entry's compare with the ROB head, which only serializing uops need,
       into the requests, the age-matrix select and ``wakeup_o``, and on to
       the ready bits and load-dependency vectors of the queues and of
       rks_prf.
     - medium
     - Each queue compares its entries with the heads one cycle ahead and
       registers the match (``at_head_q``). A serializing uop requests from
       the cycle after it reaches the head, one cycle later than before. The
       head never passes an entry that has not issued, so the match cannot
       go stale.
     - rks_iq unit test, whose model uses the heads of the cycle before,
       top-level ``walk_mispredicts`` and the tests of R10-3. Linked with
       the rks_iq of the R13 rows, the full build meets setup by 276.9 ps,
       in rks_rob (R11-3), and the management build by 440.4 ps, in rks_iq

Review of the fill-pending keep rule
------------------------------------

The rule of R10-3 was reviewed with only the requirements and the
microarchitecture document as input. The review worked the R10-3 pattern,
multiply chains and divides beside a kept load port, kept loads killed,
dropped or parked, and the fairness of every port through it. The load met its bound and the
ALU2 rules held. The rows below are the faults shown.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R13-1
     - The LSU holds ``ld_fill_pending_i`` for a run of fills (about 23
       cycles) with every integer read port idle. A load refused in the
       first cycle keeps the load port first, fused multiply-adds of two
       threads give FP0 an FP demand of three in every decision, and an
       fmin.d with two FP sources waits on FP1. ``keep_q`` froze the rank
       at load, store, FP0, FP1, so FP0 took FP ports 0 to 2 and the fmin.d
       waited for the whole run against its bound of 8, with no integer port
       contended. The paused counts hid it.
     - medium
     - Fixed. A kept load port moves to the front of the integer order
       only. The FP order and the order of the other ports follow
       ``first_q`` as in a normal decision, and ``first_q`` moves past the
       first port of that order unless it needed integer ports and got none
       of them.
     - rks_iq unit test, directed case with fill-pending held 22 cycles and
       the load port kept for 21 of them: the fmin.d reaches RR 3 cycles
       after DS (bound 2 x ``RR_REFUSE_MAX`` + 2 = 10) and the load 1 cycle
       after the input falls. The case was not run on the RTL before the
       fix
   * - R13-2
     - Every integer read port is busy, a store stream and an fcvt.d.l wait
       on other threads, and the LSU raises the input in every cycle in
       which the load port holds a fitting loan. From two cycles after the
       first refusal the load fits in every cycle, so the input never falls,
       every decision ranks the load port first and the store and FP1 ports
       get nothing for ever. Both wait assertions paused on ``keep_q``
       itself, so neither the hang nor a flag that never clears failed a
       check. An LSU that follows the old interface text could also hold the
       input for 7 + held fills cycles, up to every LQ entry of every thread.
     - high
     - Fixed in part. The interface now bounds the input: the LSU raises it
       only while it holds a fill and lowers it once those fills are placed,
       so a run with *k* fills held lasts at most 7 + *k* cycles plus the
       fills that arrive during it. The bounds of store and FP parts skip
       the cycles with the input high two to five cycles before, not the
       cycles decided with ``keep_q``. ``a_keep_follows_fill`` checks that
       ``keep_q`` is set only within four cycles after a high input,
       ``a_keep_ends_on_low`` that a kept loan in a cycle with the input low
       clears it, and ``a_kept_after_fill`` in each queue that no loan is
       kept without a recent high input. A store or FP part that reads an
       integer register can still wait for a whole run of the input while
       every integer port is busy, which the bound leaves to the LSU.
     - rks_iq unit test (the three assertions through the directed cases
       and the random phases with fill-pending high in 15% of cycles).
       Top-level ``fill_pending_stream``, ``fair_alu``, ``mix_four``,
       ``fp_mispredict``, ``review_mul_chains``, ``replay_pairs`` and
       ``cov_ports_lent`` with the assertions on
   * - R13-3
     - Read literally, an amoadd waiting for its ROB head behind a 300-cycle
       miss counted toward the load port's demand. A kept load killed by its
       thread's squash then left ``keep_q`` set with the input low, and every
       decision lent a victim's ports to the load port for nothing for about
       300 cycles.
     - medium
     - Fixed. The document defines the demand with the ready of the wait
       bounds, including the ROB-head and store-address rules, which the
       RTL already used, so such an AMO adds no demand. In addition a kept
       loan that gave the load port its demand and found no load clears
       ``keep_q``.
     - rks_iq unit test, directed case of a kept load killed while an AMO
       waits for its head: ``keep_q`` is clear in the cycle after the squash
       (bound 2) and stays clear for 20 cycles
   * - R13-4
     - The interface said that a held-back load keeps the load port first
       until a load issues, and counted the cycles with the input high in
       which the load could have been selected. The microarchitecture
       document set the flag only for a load that fit its loan, ended it at
       a select even of a load dropped there, and counted the cycles in
       which the load fits and is refused. A model written from the
       interface mispredicts a load's issue cycle by one.
     - low
     - The interface's Load issue and result now states the rule of the
       microarchitecture document, with one wording for the uncounted cycles.
     - None (documents)
   * - R13-5
     - The order of the borrowing ports in the loan decision was not given,
       "plus at most two" contradicted the section's own cycle numbers,
       whether AMO, LR and SC count as loads for the flag was not said, and
       ``keep_q`` had no reset value in the register table.
     - low
     - The port order (load, store, FP0, FP1) and the reset value are given,
       the flag's rule is a table of cycles, and AMO, LR and SC are loads
       for it.
     - None (documents)

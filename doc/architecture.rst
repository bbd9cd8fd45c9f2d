Microarchitecture
=================

Rakvere-SMT is the rename, schedule, execute and commit back end of a
four-thread RV64GC out-of-order core. It takes up to four decoded micro-ops
(uops) a cycle from the decode queue and ends at commit. This page describes
the units, the pipeline and the rules that hold between units. What is seen at
the block's ports and registers is given in the Interface specification.

Builds
------

One source gives four builds. The build is selected by a define in its file
list, and every size comes from ``rks_pkg``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full (``rks_full.f``)
     - Management (``rks_mgmt.f``)
     - Formal (``rks_formal.f``)
     - Layout (``rks_layout.f``)
   * - Threads
     - 4
     - 2
     - 2
     - 2
   * - Integer physical registers
     - 192
     - 96
     - 48
     - 72
   * - FP physical registers
     - 160
     - none
     - none
     - 72
   * - Renamed integer registers per thread
     - 31
     - 31
     - 19
     - 31
   * - ROB entries
     - 128
     - 64
     - 16
     - 16
   * - Checkpoints (per thread)
     - 16 (6)
     - 16 (6)
     - 4 (3)
     - 4 (3)
   * - Issue queues
     - INT0, INT1, MEM, FP, 16 entries each
     - INT0, INT1, MEM, 16 entries each
     - INT0, INT1, MEM, 4 entries each
     - INT0, INT1, MEM, FP, 4 entries each
   * - Rename buffer per thread
     - 8
     - 8
     - 4
     - 4
   * - Suspension window
     - 256 to 65,536
     - 256 to 65,536
     - 8 to 64
     - 256 to 65,536

The management build has no FP maps, free list, queue or ports. Its top level
has no FP ports at all.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit
     - Work
   * - RB
     - rks_rename
     - Decode slots written into the per-thread rename buffers, resource needs
       of each uop computed on write
   * - RN0
     - rks_disp, rks_rename
     - Admission of every thread's head group from registered state, thread
       pick, map reads of every thread's head group with the pick as the last
       mux level
   * - RN1
     - rks_rename, rks_free, rks_ckpt
     - Free-register pop, intra-group fix-up, map write, checkpoint capture,
       ROB id and LQ/SQ index assignment
   * - DS
     - rks_rob, rks_iq, rks_prf
     - ROB write, queue write with source ready bits, destination ready bits
       cleared
   * - IS
     - rks_iq, rks_replay
     - Wakeup and age-matrix select, one select per port, read ports lent
       for the next cycle
   * - RR
     - rks_prf
     - Register read at the ports given at select, bypass select
   * - EX
     - rks_exu (ALU ports), rks_prf (memory and FP ports)
     - Execute; branches resolve in ALU0; memory and FP requests registered
       for the ports
   * - WB
     - rks_exu, rks_prf
     - Register file written from the WB flops, completion sent to the ROB
   * - CM
     - rks_rob
     - Up to four uops a cycle retired across threads

Exactly one thread renames in a cycle, up to four uops from the head of its
rename buffer. RN1, DS and the queues never stall, so nothing after RN0 needs a
skid buffer.

Cycle numbering
~~~~~~~~~~~~~~~

In the tables below a uop is selected in cycle *n*. Every stage register is
named by the cycle in which its contents are used.

.. list-table:: Integer ports
   :header-rows: 1

   * - Uop
     - Wakeup of consumers
     - EX
     - WB flop valid
     - Register file readable in RR
   * - Single-cycle ALU (ALU0, ALU1, ALU2)
     - *n*
     - *n* + 2
     - *n* + 3
     - *n* + 4
   * - Multiply (ALU2)
     - *n* + 2
     - *n* + 2 to *n* + 4
     - *n* + 5
     - *n* + 6
   * - Divide (ALU2)
     - *n* + 65
     - *n* + 2 to *n* + 67
     - *n* + 68
     - *n* + 69

In general a result of latency *L* wakes its consumers in *n* + *L* - 1 and is
in the WB flop in *n* + 2 + *L*. A consumer selected one cycle after the wakeup
reaches EX while the result is in the WB flop (bypass level 1). A consumer
selected two cycles after it reaches EX one cycle after the write (bypass
level 2, a second flop in rks_prf), because it read the register file in the
cycle of the write. The register file is always written from flops.

ALU2's WB flop is shared by single-cycle ops, the multiplier and the divider.
rks_iq keeps a write-slot reservation vector for it. A select claims the WB
cycle its result will use, and a select whose cycle is taken is not made.
Only one divide is in flight. rks_iq keeps the divider busy for the whole
latency, also after a squash of the divide.

A multiply selected in *n* claims the WB cycle that a single-cycle uop
selected in *n* + 2 needs. The rule that keeps multiplies from taking every
such cycle, and the wait bound of every kind of uop, are given in `Shared
ports and wait bounds`_.

.. list-table:: Memory and FP ports
   :header-rows: 1

   * - Uop
     - Port request valid
     - Result at the port
     - Result in the WB flop, completion and wakeup
   * - Load, hit
     - *n* + 3
     - *n* + 7
     - *n* + 8, speculative wakeup already in *n* + 5
   * - Load, miss
     - *n* + 3
     - *n* + 7 miss, fill at *f*
     - *f* + 1, normal wakeup
   * - Store, address or data part
     - *n* + 3
     - response to the address part at *n* + 7
     - completion when both parts are done
   * - FP port *p*, latency *L*
     - *n* + 3
     - *n* + 3 + *L*
     - *n* + 4 + *L*, wakeup in the same cycle

An FP result wakes its consumers only from the FP WB flop. The FP pipes are
outside the block, so the result exists only from *n* + 3 + *L* on the FP
result port, and rks_prf bypasses only from its own WB flops. A consumer
selected earlier would need the result bypassed from the result port into the
FP request register, which rks_prf does not have. The consumer's source then
needs an FP read port. It is selected at the earliest in *n* + *L* + 5 if its
port holds an FP loan that fits in that cycle, and otherwise in *n* + *L* + 6,
because the loan follows its first request. FP read ports that no demand takes
are lent to FP0 and FP1 by default, two each when nothing else reads FP
registers, so a consumer with at most two FP sources fits in *n* + *L* + 5 and
a fused multiply-add, which has three, waits until *n* + *L* + 6. A chain of
dependent FP uops alone on one port therefore selects one uop every *L* + 5
cycles: 9 on FP0 (10 for fused multiply-adds), 7 for FP1's two-cycle
operations and 25 for its divides and square roots.

Resource accounting
-------------------

Admission at RN0 reserves every resource the group will use. Its inputs are
flops: counters in rks_disp, the buffer heads with their precomputed needs,
the register limits from rks_free and the priority order from rks_alloc.
rks_disp decrements a counter when it admits a group and increments it by the
registered release counts of the unit that owns the resource.

.. list-table::
   :header-rows: 1

   * - Resource
     - Counted in
     - Released by
   * - ROB entries of the thread's partition
     - rks_disp
     - ``release_o`` of rks_rob: commits, squashed entries once reusable
   * - Issue-queue entries, per queue and per thread (cap and reserve)
     - rks_disp
     - ``iq_release_o`` of rks_iq: issued, confirmed or squashed entries
   * - LQ entries of the thread
     - rks_disp
     - load commits, squash
   * - SQ entries of the thread
     - rks_disp
     - drains, squash of unreleased stores
   * - Integer and FP registers
     - rks_free
     - commit, walk, restore

Release counts are registered by the owner, so a release in cycle *c* is
visible to admission in *c* + 2 at the latest. The RN0 pick never takes the
thread of the squash of its cycle, but a group already at RN1 in the squash
cycle is ignored by every unit at the edge and gives its reservations back.
rks_disp keeps a copy of what it admitted in the previous cycle for this. To
keep such groups rare, the pick of the resolution cycle puts a thread whose
branch or jump is in ALU0's EX stage behind every other thread (see `Thread
select and suspension (rks_alloc)`_).

The reservations of such a group return only at the end of the squash cycle,
so admission in that cycle reads a second set of register limits and queue
rooms, formed in the cycle before without that cycle's pick. rks_free
registers the limits as ``int_limit_unpromised_o`` and
``fp_limit_unpromised_o``, and rks_disp registers the rooms. rks_disp chooses
the second set when the squash mask names the thread of its RN1 copy, so
a discarded group costs no other thread a rename cycle or a register.

A group is cut at the first uop that does not fit, at a second uop that takes
a checkpoint, after a serializing uop, and never spans more than four uops.

Register limits
~~~~~~~~~~~~~~~

rks_free keeps a bitmap of free registers per class, four pickers banked by
register number modulo 4, and a pre-pick queue of eight. A register in the
queue still counts as free. ``int_limit_o[t]`` (and ``fp_limit_o[t]``) is the
number of registers, 0 to 4, a group of thread *t* may take in this cycle. It
is the smaller of:

- the queue entries not promised to the group admitted in the previous cycle
  (that group pops them at RN1 in this cycle), and
- the largest *k* with ``free - k >= sum over other active threads u of
  max(0, 4 - occupancy[u])``, where ``free`` excludes the registers promised
  to the previous group.

Both are computed from flops. Registers freed in a cycle (by commit, walk or
restore) enter ``free`` and leave the occupancy of their thread in this rule
one cycle later than in the counts themselves, which can only lower a limit.
The pickers move at least one register a cycle from the bitmap into the queue
while any is free, so a thread whose need fits its reserve is admitted within
a bounded number of cycles.

``int_limit_unpromised_o[t]`` (and ``fp_limit_unpromised_o[t]``) is the same
limit without the promise to the group admitted in the previous cycle. It is
never lower than ``int_limit_o[t]``, and rks_disp reads it only in a cycle in
which that group is discarded at RN1, because its pops are then ignored and
its registers stay at the queue head.

Occupancy of a thread and class is its number of in-flight destinations. It
rises at the RN1 pop and falls at commit (the destination becomes committed),
when a walk frees the register, and by the counts of a restore. The
conservation invariant is ``free + sum of occupancy = physical registers -
threads x renamed registers`` for each class.

Rename
------

rks_rename holds the rename buffers (eight uops a thread), the speculative
maps in flops (x1 to x31, and f0 to f31 in the full build) and the RN0 and RN1
stage registers.

The buffer returns a credit for each entry that leaves it. ``dec_credit_o[t]``
is registered and carries the number of entries of thread *t* freed in the
previous cycle: picked at RN0, flushed by a squash of the thread, or dropped
from the decode slots in the thread's squash cycle.

RN0 reads the source and old-destination mappings of every thread's head
group in parallel and muxes them by the pick. A map entry written by RN1 in the
same cycle for the same thread is bypassed. RN0 also finds the intra-group
dependencies. RN1 takes the pre-picked registers in group order from
``fl_int_head_i`` (and ``fl_fp_head_i``), replaces a source written by an
older uop of the group with that uop's new register (same class only), writes
the map and sets ``src_in_group`` for those sources. x0 reads as a zero
operand (``pr_t.valid`` low) and never allocates.

RN1 assigns:

- ROB ids in order from ``rob_tail_i[t]``, wrapping within the thread's
  partition (``part_i[t]``),
- ``lq_idx`` and ``sq_idx``, the LQ and SQ tails before the uop, so that a
  load's own entry is ``lq_idx``, a store's own entry is ``sq_idx``, and the
  youngest older store of a load is ``sq_idx - 1`` when ``sq_any`` is set,
- a checkpoint to the group's checkpointing branch if ``ckpt_avail_i[t]`` is
  set, with id ``ckpt_next_id_i``; otherwise the branch is marked
  ``ckpt_none`` and recovers by ROB walk.

The checkpoint holds the map after the branch's own rename, not after the
whole group. ``ckpt_take_o.slot`` is the branch's position in the group, and
registers allocated by later uops of the group go into the new checkpoint's
allocated-since vector.

Map writers and their priority in one cycle, highest first: trap copy from the
committed map, checkpoint restore, walk, RN1. Trap copy and restore only write
a thread whose RN0 and RN1 groups are discarded in that cycle, so the RN1 write
never meets them on one thread. Within the four walk slots, slot 0 is the
youngest uop, and where two slots write one map entry the higher slot wins.

Checkpoints
-----------

rks_ckpt holds 16 checkpoints, at most six per thread. Each holds the owner
thread, the branch's ROB id, the maps after the branch, an allocated-since
vector and count per class, and the ROB, LQ and SQ tails after the branch.
Every register the owner allocates after the branch sets its bit in every live
checkpoint of that owner and raises its count.

On a mispredict with a checkpoint, ``restore_o`` is driven in the cycle after
resolution from the checkpoint named by ``br_res_i``. rks_ckpt copies the
checkpoint named by ``br_ex_i`` in the resolution cycle, with that cycle's
allocations, walk frees and restores applied, so that every field of
``restore_o`` except ``valid`` comes from a flop. In the squash cycle rks_rename
copies the maps back, rks_free ORs the vectors into its bitmap and lowers the
owner's occupancy by the counts, rks_rob moves the tail, rks_disp moves the LQ
and SQ tails, and rks_ckpt releases the checkpoint and every younger checkpoint
of the owner. A correct resolution releases the checkpoint. A squash of any
kind releases the owner's checkpoints younger than the squash point. Whenever
a walk frees a register, its bit is cleared from the owner's live checkpoints
and their counts drop by the same number, so each count always equals its
vector's population.

Recovery and squash
-------------------

A branch resolves in ALU0 in cycle *R*. ALU0 drives its resolution to rks_rob
in that cycle as ``br_ex_o``, combinationally from its EX stage, and also
registers it as ``br_res_o`` for *R* + 1. rks_rob forms the squash record in
*R* and registers it, so ``squash_o`` is a flop and *R* + 1 is the squash
cycle. A trap is chosen in the cycle before its squash from the head flops and
the interrupt lines. ``squash_hit()`` in ``rks_pkg`` gives the kill test.

The record names the thread and the range of ROB ids it kills,
``[first, stop)`` circularly within the thread's partition, where ``first`` is
the entry after the branch and ``stop`` is the thread's head when the record
is formed. A trap sets ``all`` and kills the whole thread. Every live uop of
the thread younger than the branch lies in that range, including a group that
is given its ROB ids at RN1 in the squash cycle, because one entry of each
partition is always kept free. ``wrap`` is precomputed, so a holder of a uop
pays two 7-bit compares and a mux.

At most one squash is registered a cycle. A mispredict always wins the cycle. A
trap (exception, interrupt, mret, fence.i or memory-order refetch at a ROB head)
is registered only in a cycle with no mispredict, at most one a cycle. Other
traps wait at their heads. ``br_ex_o`` of a branch that the squash of the same
cycle kills forms no record, so a younger wrong-path branch in EX in *R* + 1
never resolves.

Timing rules
~~~~~~~~~~~~

The squash acts on state at the clock edge that ends the squash cycle. No unit
gates an output with the squash in the cycle it arrives. A uop that is on a
stage register's output in the squash cycle still drives that output, and the
next holder, which sees the same squash, drops it at the edge. Every stage
register, queue entry and tracking pipe therefore applies ``squash_hit()`` to
its own next state only. The following outputs are driven for killed uops in
the squash cycle, and the table says why no live state is hit.

.. list-table::
   :header-rows: 1

   * - Output in the squash cycle
     - Why it is harmless
   * - Selects of killed queue entries (rks_iq)
     - rks_iq's issue register and wakeup pipes drop them at the edge, so they
       never reach RR. A killed entry leaves the queue once, counted once in
       ``iq_release_o``. A write slot it claims on ALU2 or FP port 1 and the
       divider time it books stay unused.
   * - Speculative load wakeup and ``shadow_alloc_o`` of a killed load
       (rks_iq)
     - rks_replay takes the slot and clears it in the next cycle, as it does
       for every slot of a killed load, because no response will come. The
       wakeup reaches only the load's own consumers, which are killed at the
       same edge, and the scoreboard entry of the load's destination, which DS
       clears before the register has a new reader.
   * - Wakeups from killed producers
     - Only younger uops of the same thread depend on them, and those are
       killed at the same edge.
   * - WB of a killed uop that was in EX in *R* (register write, ready bit,
       completion)
     - Its destination is still its own in-flight register. The register is
       freed at the end of the squash cycle and can be popped by RN1 no earlier
       than two cycles later, when DS clears its ready bit again. rks_rob
       ignores a completion of an entry the same cycle's squash kills.
   * - Load and store parts issued to the LSU in the squash cycle
     - ``lsu_squash_o`` follows in the next cycle and covers them. The LSU
       drops them and returns no result for them.
   * - Load result or fill of a killed load on the response port
     - rks_prf does not register it into WB. Its hit or miss still reaches
       rks_replay, whose clear or cancel touches only the load's own
       dependency tree, which is killed at the same edge.
   * - Read ports lent to a port whose part is killed (rks_iq)
     - A killed part adds no demand from its squash cycle on. A loan made in
       the cycle before the squash is used by the port's oldest fitting part
       or left idle, and a killed part that uses it only wastes the ports,
       because the issue register drops it.
   * - RN1 pop of a killed group
     - rks_free, rks_ckpt, rks_rob and rks_disp ignore the group at the edge:
       the pre-pick queue does not advance, occupancy and allocated-since
       vectors are not updated, the ROB tail and LQ/SQ tails do not move and no
       checkpoint is taken. The group does not enter DS, and its reservations
       return.
   * - CSR request of ALU0
     - rks_rob applies a CSR write at the edge only if the squash does not kill
       it.
   * - ``br_ex_o`` of a branch that the squash kills
     - rks_rob forms no record from it, and ``br_res_o`` is not valid for it in
       the next cycle.
   * - Shadow slot held or allocated by a killed load
     - rks_replay clears it in the next cycle. Only the load's own dependency
       tree carries its bit, and that tree is killed at the edge.

The RN0 pick is the one place where the squash thread is read inside a path
that crosses units: rks_disp leaves the squashed thread out of the pick in the
squash cycle, so that no other thread loses that rename cycle. It reads
``squash_thread_o`` of rks_rob at the start of admission, a per-thread mask
registered beside ``squash_o`` with the same meaning (bit *t* is set when
``squash_o`` is valid for thread *t*). The mask has flops of its own with few
loads, so the pick waits neither for the buffer tree of the broadcast, which
reaches every unit, nor for a compare of the thread number. rks_rename
likewise takes the group of the thread set in the one-hot ``pick_thread_o`` of
rks_disp rather than decoding ``pick_o.tid`` in front of the rename buffers.
The mask flops hold the inverse, because in true form they equal the redirect
valid bits and synthesis would merge the two.

The pick of the resolution cycle cannot leave the mispredicting thread out,
because ALU0 decides the mispredict in that cycle. rks_alloc therefore orders
a thread with a branch or jump in ALU0's register read behind the others one cycle ahead, from rks_iq's
issue register, even when the thread is starved, and a restore mark does not
lift it over the others in that cycle. Its wrong-path group is then picked in
the resolution cycle only when no other thread can rename. In the squash
cycle the same mask selects the register limits and queue rooms
formed without that group (see `Resource accounting`_), so its loss at RN1
costs nobody a rename cycle or a register.

That demotion must not fall on the restore mark's own pick in *R* + 3, which
it would whenever an older branch or jump of the thread is selected for ALU0
in *R* + 1. rks_iq therefore selects no branch, JAL or JALR of a thread in that
thread's restore cycle *R* + 1. It reads ``restore_mask_o``, which rks_ckpt
registers in *R* from ``br_ex_i`` and the squash of *R*, and which equals the
thread of ``restore_o`` in *R* + 1. The mask is applied to the INT0 queue's
requests before the age-matrix select, so ALU0 takes the oldest other ready
uop in that cycle, of any thread, and the held uops request again in
*R* + 2. No older branch or jump of the restored thread resolves in *R* + 3,
and one that was ready in *R* + 1 resolves in *R* + 4 at the earliest.

Every path between units starts or ends at a flop. Besides the RN0 pick, the
five paths below pass through a unit with no flop on them. Each starts and
ends at flops of the neighbouring units, so the cycle must hold all three
parts. A unit synthesized alone gives such a path no time, because both of its
ports take half the cycle, and the linked timing of ``make synth`` checks it.

.. list-table::
   :header-rows: 1

   * - Path
     - Starts at
     - Passes through
     - Ends at
   * - RN1 allocation
     - Pre-pick queue heads of rks_free
     - Group-order mux and checkpoint map merge of rks_rename (``alloc_o``,
       ``ckpt_take_o``)
     - Occupancy counts and limits of rks_free, checkpoint storage and
       restore copy of rks_ckpt
   * - Branch resolution
     - RR-to-EX registers of rks_prf and the WB flops, through the bypass mux
     - ALU0 compare, JALR adder and target select of rks_exu (``br_ex_o``)
     - Squash, redirect and trap registers of rks_rob
   * - CSR access
     - RR-to-EX registers of rks_prf, through the bypass mux
     - Operand select of ALU0 (``csr_req_o``) and the CSR read of rks_rob
       (``csr_rsp_o``)
     - CSR file of rks_rob and the ALU0 WB flop
   * - Wakeup
     - Queue entries of rks_iq. The clear and cancel flops of rks_replay
       (``ld_clear_o``, ``ld_cancel_o``) join only after the select, in the
       drop of a selected uop
     - Age-matrix select and wakeup bus of rks_iq (``wakeup_o``)
     - Entry ready bits of rks_iq and the scoreboard of rks_prf
   * - DS ready read
     - DS register of rks_rename (``ds_uop_o``)
     - Scoreboard read of rks_prf (``ds_rdy_o``)
     - Queue entries of rks_iq

In the squash cycle of thread *t*:

- the rename buffer of *t* is emptied and the decode slots of *t* are dropped,
  with their credits returned,
- a pick of *t* at RN0 is not made and a group of *t* at RN1 is ignored at the
  edge, as above,
- a group of *t* at DS still writes its ROB entries, marked killed, with their
  registers, so that a walk or trap flush that starts in the next cycle from
  the tail assigned at RN1 frees them; it writes no queue entry,
- queue entries, RR, EX and WB stage registers, the multiplier and divider, the
  FP tracking pipes and pending load results of killed uops are dropped at the
  edge,
- rks_disp moves the LQ and SQ tails back and drives ``lsu_squash_o`` in the
  next cycle.

The three squash kinds differ in what follows:

- ``SQ_RESTORE``: the checkpoint is restored in the squash cycle. The thread
  may rename from the next cycle.
- ``SQ_WALK``: rks_rob's walk engine walks the thread's entries from the tail
  back to the branch, four a cycle, writing each old mapping back into the map
  and freeing the new register. The thread renames again after the walk.
- ``SQ_TRAP``: every uop of the thread is killed, its checkpoints released and
  its speculative maps copied from the committed map in the squash cycle. The
  walk engine then frees every in-flight destination of the thread, with no
  map writes.

A restore of a thread that is walking cancels the walk in the same cycle,
including that cycle's frees and map writes, because the restored vector
already covers every register the walk has not freed. A trap of a walking
thread turns the walk into a trap walk that continues from its current
position to the head. An uncheckpointed mispredict older than the walk's
current position moves the walk's stop point back.

There is one walk engine. Requests of other threads wait in a per-thread
pending flag, and ``walk_busy_o[t]`` keeps a thread out of rename while its
walk is pending or running.

A trap keeps the thread's released stores: the LSU squash names the SQ entry
after the last released store, and only unreleased SQ entries are freed.

Scheduler
---------

rks_iq holds INT0 (ports ALU0 and ALU1), INT1 (ALU2), MEM (load and store
ports) and, in the full build, FP (FP0 and FP1). Each queue has 16 entries, an
age matrix and one oldest-ready select per port. A uop is bound to its port at
RN0 by rks_disp: branches, jumps, CSR and system uops to ALU0, multiplies and
divides to ALU2, other ALU uops to ALU0, ALU1 or ALU2 by queue occupancy, loads
and AMOs to the load port, stores to the store port, FP uops to FP0 or FP1.

At DS, rks_prf returns each source's ready bit and load-dependency vector from
its scoreboard (``ds_rdy_o``), with ``src_in_group`` sources read as not ready.
rks_iq ORs in the wakeups of the same cycle. rks_prf clears the ready bits of
the group's destinations at DS.

Wakeups are broadcast by rks_iq (``wakeup_o``: the ALU ports and the
speculative load wakeup) and by rks_prf (``late_wakeup_o``: load fills,
AMO results and FP results). rks_prf's scoreboard records every wakeup at the
end of its cycle.

A store's address and data parts issue separately on the store port. A ready
address part goes ahead of every data part, oldest first, and a data part is
selected, oldest first, only in a cycle with no address part ready. A load is
selected only when every older store of its thread has had its address part
selected, so a load reaches the LSU only after every older address part of its
thread.
Serializing uops (CSR, fence, fence.i, AMO, mret, ecall, ebreak, wfi) issue
only at their thread's ROB head (``rob_head_i``). Each queue compares its
entries with the heads one cycle ahead and registers the match, so a
serializing uop requests from the cycle after it reaches the head, and the
head pointer of rks_rob reaches no request. The head never moves past an
entry that has not issued, so the registered match cannot go stale. Branches, JAL and JALR of a
thread are not selected in its restore cycle (``restore_mask_i``, see
`Recovery and squash`_).

The load, store and FP ports have no read ports of their own. rks_iq lends
them integer read ports of the ALU ports and the four FP read ports one cycle
ahead, from flops, and each select only takes a part whose reads fit the ports
its port holds in that cycle. A selected part therefore always has its ports.
rks_iq writes the read port of every source into the issue register (``rd``
in ``issue_t``), and rks_prf only reads the ports it is given, so no
arbitration lies between the issue register and the register-file read. rks_iq
frees an entry at the select of its last part, or later for an entry held in a
load shadow.

While ``fill_pending_i`` is high, rks_iq selects no load, so a load-issue cycle
is left empty within the bound that the Interface specification gives for the load port,
and the LSU can deliver its fill in the matching result cycle. The input arrives late in the cycle, so the memory
queue applies it to the load port's grant after the age-matrix select and
never to the requests. The other queues do not read it, and it has no path to
the wakeups or to the ready bits and load-dependency vectors of any queue.
Besides the grant, it reaches only the multiplexer in front of the loan flag
``keep_q`` and the last increment of the memory queue's release count, which
adds the load port's leaving entry after every other term.

Load-hit speculation and replay
-------------------------------

A load selected in *n* wakes its consumers speculatively in *n* + 5. In that
cycle rks_iq takes the free shadow slot offered by rks_replay
(``shadow_free_i``), puts the slot's bit into the wakeup's load-dependency
vector and reports it in ``shadow_alloc_o``. The slot lives until the load's
resolution cycle *n* + 8, in which rks_replay, from the registered hit or miss
of *n* + 7, drives either ``ld_clear_o`` (hit) or ``ld_cancel_o`` (miss) for
the slot. A slot is offered again only from the cycle after it is cleared.

Only single-cycle ALU uops and multiplies may issue with a non-empty
load-dependency vector. Their entries stay in the queue until every bit is
cleared.

The masks of a cycle apply to everything written or selected in that cycle:
scoreboard entries, the ready bits written at DS, the wakeups broadcast, and
the uops selected. A cancel:

- kills the uops carrying the bit in RR and EX (no register write, no
  completion) and in the multiplier,
- drops a uop selected in that cycle with the bit, which sends no wakeup and
  does not issue,
- returns their queue entries to waiting,
- clears every scoreboard entry and source ready bit set with that bit,
  including the load's own destination.

The masks do not decide which uops are selected in their cycle. A uop that
needs an empty vector (every uop except single-cycle ALU uops and
multiplies) may be selected in *n* + 8 when its only bits belong to the
resolving slot. On a hit it issues then, and on a miss it is dropped like a
speculative uop with the bit. A wakeup therefore never carries a bit of its
cycle's clear or cancel.

The fill writes the register and wakes the consumers through the normal late
wakeup. Late wakeups (the fill and the FP results) carry an empty vector. A
squashed load's slot is cleared in the cycle after the squash cycle.

A part that a miss dropped or returned to waiting is not selected again
before the fill of that load has woken the load's destination, and it is
ready again in the cycle after the last wakeup of the sources that the cancel
hit. A consumer of the load itself is therefore ready in the cycle after the
fill's wakeup, and a consumer further down the tree in the cycle after the
wakeup of its producer's second select. From then on the part waits no longer
than the bound of its kind in `Shared ports and wait bounds`_. A part that
depends on two loads can be cancelled once for each of them.

AMO, LR and SC results are not speculated: their consumers wake on the result.

Execute
-------

rks_exu has ALU0 (integer ALU, branches and jumps, CSR read-modify-write at
the ROB head, system uops), ALU1 (integer ALU) and ALU2 (integer ALU, a
three-stage pipelined 64 x 64 multiplier and a 66-cycle iterative divider). Its
operands come from rks_prf's bypass mux (``ex_opnd_i``). Results are written
into the WB flops (``wb_o``), from which rks_prf writes the register file and
rks_rob gets the completion.

ALU0 resolves every branch and jump in EX and drives the result on
``br_ex_o`` in that cycle, whether or not the squash of the cycle kills it.
``br_res_o`` carries the same record from a flop in the next cycle, with valid
dropped for a branch that the squash killed in EX. The taken target
(``pc + imm``), the fall-through and their compares with the predicted next PC
are formed in RR from ALU0's issue slot (``rr_uop_i``) and registered, so in EX
the condition only selects between two flops. A JALR compares ``rs1 + imm``
with the prediction bit by bit, using the identity that ``x + y == k`` exactly
when ``x ^ y ^ k`` equals the carries that ``x``, ``y`` and ``k`` imply one bit
lower, so no carry chain lies before the mispredict bit. The JALR target
itself comes from an adder and is only registered by rks_rob.

A CSR uop reads and writes the thread's CSR file in rks_rob through
``csr_req_o`` and ``csr_rsp_i`` in its EX cycle. It issues only at the head and
the thread renames nothing after it until it commits, so the write in EX is
safe. ``csr_req_o`` is not gated by the squash, and rks_rob applies the write
only if the squash of that cycle does not kill the uop.

Commit
------

rks_rob holds 128 entries in flops, split into contiguous per-thread
partitions by the number of active threads: 32 each with three or four, 64 each
with two, 128 alone (in the management build 32 each with two, 64 alone). Entry
index modulo 4 selects a bank. ``part_o[t]`` gives the base and size minus one
of the partition. Ages within a thread are taken from its head.

Up to four uops retire a cycle. Each thread offers its leading completed
entries, stopping before a trap, and slots go round-robin among the threads.
``commit_o`` is registered: it is valid in the cycle after retirement, and
rks_free, rks_disp and rks_regs act on it in that cycle. A store retires only
with ``st_release_ready_i`` of its thread. A fence or fence.i retires only when
every released store of its thread has drained.

Interrupts are taken at a thread's head, in the order external, software,
timer, when the head uop is not a serializing uop. A thread takes interrupts
while it is active, also in the drain that parks it, and none while it is
parked. Every trap is chosen at a head one cycle before its squash is
broadcast, and its thread retires nothing in the cycle of the choice.

The thread-enable register sets a target. While it differs from the active
set, rks_rob asserts ``drain_o``: rks_disp renames nothing, and once every
partition is empty the partitions change and ``active_o`` takes the target. A
parked thread keeps its committed state and the contents of its rename
buffer.

Thread select and suspension
----------------------------

rks_alloc registers a priority order (``prio_o``) each cycle. With ICOUNT
enabled it orders eligible threads by uops renamed but not issued
(``icount_i``), ties round-robin, and a thread that was eligible but not
picked for 16 cycles goes first. With ICOUNT disabled the order is
round-robin. A thread whose branch or jump resolves in the cycle of the order
goes behind the others, starved or not. rks_disp picks the first admissible
thread in that order, except that a thread restored from a checkpoint wins the
first cycle in which its correct-path group is admissible and no older branch
of it resolves. A suspended thread (``susp_o``) never wins.

The suspension policy follows the reference document on thread suspension for
physical register file allocation (Wang and Lin, "Efficient Physical Register
File Allocation with Thread Suspension for Simultaneous Multi-Threading
Processors", section 4) on the integer pool. The window, thresholds and the
decision latency are specified in the Interface specification.

Unit details
------------

The rules below complete the sections above for each unit. They are the
behavior the unit testbenches check.

Rename (rks_rename)
~~~~~~~~~~~~~~~~~~~

Every squash of a thread, whatever its kind, empties its rename buffer, drops
its decode slots and discards its RN0 pick and RN1 group at the edge, because
every uop held there is younger than any uop in the ROB. In the next cycle
``dec_credit_o`` returns the buffer count plus the dropped slots. Decode slots
and picks are ignored while ``rst_ni`` is low. The squashed RN1 group still
drives its pops, ``alloc_o``, ``ckpt_take_o`` and ``rn1_sum_o`` in the squash
cycle, and rks_free, rks_ckpt, rks_rob and rks_disp ignore them. It does not
enter DS and does not write the map.

A uop whose destination is also written by an older uop of its group gets that
uop's new register as ``pdst_old``. In a build without FP an FP source reads as
no operand. A walk slot that names x0 is ignored. The RN0 map read of a thread
sees the same cycle's RN1 writes of that thread. RN1 reads the wide uop fields
(PC, instruction bits, immediate, predicted target) straight from the rename
buffer, which is safe because the credit of a picked entry returns only in the
RN1 cycle. The pops, ``alloc_o``, ``ckpt_take_o`` and ``rn1_sum_o`` are
combinational in the RN1 cycle and are not gated by the squash, so the owners of the tails, the
checkpoint availability and the queue heads update them at the end of that
cycle.

``rb_need_o`` comes straight from flops of the rename buffers. The valid bit
of each head slot has a flop of its own, set from the next buffer count,
because the count fans out to every entry's write decode and would reach
admission late.

Admission and steering (rks_disp)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Admission reads room registers that are computed at the end of each cycle from
that cycle's counters, after admission, releases and squash, and from that
cycle's active set and queue caps. A changed queue cap on ``cfg_i`` therefore
reaches admission in the next cycle, and the group picked in the first cycle
that carries it is still admitted under the old cap. No pick is held for a
cap change. The rooms of the first cycle of a new active set, however, were
formed for the old set, with its caps, reserves and ROB partitions, so no
thread is picked in that cycle. rks_disp keeps the set its rooms were formed
for in ``room_set_q`` and holds the pick while it differs from ``active_i``.
Such a cycle is called a held cycle below. Groups picked from the next cycle
are admitted under the new set. ``room_set_q`` resets to zero, so the first
cycle after reset is a held cycle as well, and its rooms are zero in any case,
because the rename buffers are still empty. The ROB partition of a thread is
the ROB size divided by the active thread count rounded up to a power of two,
and one entry of it is kept free, because the squash names the first killed
entry and the entry after a mispredicting branch must never be the head.

Each room is held as a thermometer code of 0 to 4 entries. A slot of the head
group is checked against the bit selected by its rank among the older slots
that take the same resource, so admission needs no adder, and the pick is one
AND-OR level over the eligible threads with a precedence matrix decoded from
``prio_i``, ``resolving_i`` and the restore marks. The next rooms are formed from the counts
before the pick, saturated to eight, less what the pick takes, so the pick
reaches only a 4-bit compare ahead of the room flops.

The LQ and SQ head and tail pointers carry a wrap bit, so a thread can hold all
16 LQ and 16 SQ entries. ``lq_tail_o``, ``sq_tail_o`` and the LSU squash carry
the index only. A checkpoint or a walk names the tail after the branch by its
index, and the new tail is found by stepping back from the current tail by the
index distance. On a full queue a distance of zero means that every entry is
dropped, never that none is. This holds because a uop steered to ALU0
(branches, jumps, CSR and system uops) is admitted only while an LQ and an SQ
entry are free behind the older slots of its group, so no squash point is ever
younger than a full LQ or SQ.

The issue-queue room of thread *t* in queue *q* is the smaller of its cap room
(``QUEUE_CAP`` less the entries it holds, while two or more threads are active)
and its share of the free entries. A group of thread *t* taking *k* entries of
queue *q* is admitted only if ``free - k >= sum over other active threads u of
max(0, reserve[u][q] - held[u])``. The reserve of a thread in a queue is
``QUEUE_RESERVE`` (2) plus a raise of at most ``QUEUE_RESERVE_SHORT -
QUEUE_RESERVE`` entries, up to ``QUEUE_RESERVE_SHORT`` (4, a quarter of the
queue). A suspended thread has no raise.

A thread asks for a raise of a queue for ``SHORT_HOLD`` (16) cycles after its
head group was cut by its room in that queue. A cut counts when the first uop
left out of the group was refused for room in its own queue. A raise is
granted the way a group is admitted, from the entries the thread holds before
the cycle's pick. Steps up to the entries it already holds cost nothing and
are granted at once. The other steps go to one asking thread per queue and
cycle, the first in pick order (restored threads first, then ``prio_i``), and
only as far as the free entries left after that cycle's pick exceed the
deficits of every active thread. The rooms of the other threads in the next
cycle are lowered by the steps granted at a cost. Counting the held entries
before the pick can only overstate that cost.

The request and the raise end when the hold runs out, and at once on
suspension, inactivity or a drain. While the thread cannot rename (its squash
cycle, a walk or a block behind a serializing uop) a cut does not renew the
request and no step is granted, so a raise lasts at most ``SHORT_HOLD`` cycles
into such a block. It is kept that long on purpose, because a thread behind a
short block, such as a CSR read, needs its entries when it resumes. A cut in a
held cycle was judged against the old rooms and the thread cannot rename in
that cycle, so it does not renew the request either. The first cycle of a new
active set follows a drain, which ends every request, so no step is granted in
it. In the formal build both reserves are 1, so no raise is granted there. The
reserves are not programmable.

The free entries of every queue therefore cover the deficits of all active
threads, raises included, in every cycle. The assertion ``a_queue_reserve``
checks this while the active set is stable.

The reserves give two guarantees. Every active thread can always obtain
``QUEUE_RESERVE`` entries of every queue (or its cap, if that is smaller),
however the other threads' missing loads fill the queues under their caps. A
thread that is held back by the room of a queue also obtains up to
``QUEUE_RESERVE_SHORT`` entries of it as entries are released beyond the
other threads' deficits, because each such entry goes to the raise of the
first asking thread in the cycle of its release, and from the next cycle no
thread above its own reserve takes it. When the deficits of the other threads
already take every free entry, for example with two threads behind missing
loads at their caps and two threads cut short, no raise is granted and each
thread keeps ``QUEUE_RESERVE``.

The larger reserve is sized by the entry turnaround. An entry picked at RN0 in
cycle *c* is written at DS in *c* + 2, selected at the earliest in *c* + 3 and admitted
again in *c* + 5, so a thread held to *r* entries of each integer queue
renames at most 2 *r* / 5 uops a cycle. With the reserve of 2 that is 0.8,
and with 4 it is 1.6, more than half of what three ALUs run. A thread that
renames freely keeps the smaller reserve, so an idle but enabled thread does
not hold back a quarter of every queue.

A plain ALU uop is bound by its position among the group's plain ALU uops,
taken modulo 3, to a port of an order of the three ALU ports. While the thread's rooms in INT0 and
INT1 both hold a whole group, the order is ALU2, ALU1, ALU0 when twice the
INT1 reservations of all threads are fewer than the INT0 reservations, and
ALU1, ALU0, ALU2 otherwise. Otherwise the thread's own rooms decide: with no
room in INT0 every plain uop goes to ALU2, with no room in INT1 they
alternate between ALU1 and ALU0, and otherwise the first order is taken when
the thread has more room in INT1 than in INT0 and the second when it has not.
The rooms are flops, so the choice is made before the buffer heads arrive.
Stores go to the store port, loads and AMOs to the load port. Uops steered
nowhere take no queue entry.

A thread is blocked once a group with a serializing uop is admitted, until a
commit slot shows that uop retired without a trap or the thread is squashed.
The thread of ``squash_i``, of any kind, is left out of the pick in the squash
cycle, and ``elig_o``, from which rks_alloc counts starvation, leaves it out as
well. A suspended thread (``susp_i``) is left out in every cycle in which the
input is high. A restore marks the thread as waiting: the first waiting thread
in priority order that is eligible wins the pick, and the mark clears when the
thread is admitted, squashed again or made inactive. The mark does not act in
a cycle in which ``resolving_i`` shows that rks_alloc put the thread last for
an older branch or jump in EX, because the group would be discarded if that
branch mispredicts. The thread then keeps its place in ``prio_i``. ICOUNT is the thread's
queue reservations. ``lsu_squash_o`` carries ``lq_none`` or ``sq_none`` when
the new tail, wrap bit included, equals the tail before the squash.

The progress bound of the interface specification (section Rename progress)
rests on two rules. A thread that is eligible and not picked becomes starved
within ``STARVE_LIMIT`` cycles and then leads the order, and a starved thread
is put last for resolving at most ``IQ_SIZE`` times between its picks. The
wait of every active thread whose own needs for its head uop can be met is
checked in simulation by ``a_progress``, which leaves out suspended cycles and
compares the rest with ``PROGRESS_BOUND``. Each suspension is checked against
its window by ``a_susp_length`` in rks_alloc. The own needs are room in the
thread's ROB partition, LQ and SQ and under its queue cap, and for the integer
registers and the queue of the head uop either room or fewer held than the
reserve. FP registers count only with room, because rks_disp does not see the
FP occupancy. Cycles of a drain, held cycles, a walk of the thread, a block
behind a serializing uop and the thread's squash cycle restart the count. The
narrower ``a_progress_admissible`` counts only cycles with an admissible head
group and compares them with ``WINDOW_MAX + PROGRESS_BOUND`` (65,616 in the
full build, 132 in the formal build). It is the property of the formal
progress job.

Thread select and suspension (rks_alloc)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The priority order puts active threads first. Next, with ICOUNT enabled or
not, it puts last a thread that is resolving. With ICOUNT enabled it then puts
starved threads first, then orders by fewer renamed-but-unissued uops, and
then by the round-robin distance from the pointer, which moves to the picked
thread plus one on every pick.

A thread's starvation count rises in every cycle in which it is eligible and
not picked, stops at 16 and clears on a pick or when the thread goes
inactive. The order registered at the end of a cycle treats a thread as
starved when its count is 16, or is 15 and the thread is eligible in that
cycle. This one rule is used in two places. With ICOUNT enabled a starved
thread leads the order, unless it is the thread picked in that cycle or it is
resolving. A starved thread that is resolving is put last like any other,
because its group picked in the resolution cycle is discarded if the branch
mispredicts, and another thread would lose that rename cycle. Such demotions
are counted between two picks of the thread, and after ``IQ_SIZE`` of them a
starved thread keeps its place. A thread that is not picked adds no INT0
entries, so it has at most ``IQ_SIZE`` branches left to resolve, and the limit
is never reached in operation. It keeps the progress bound whatever
``alu0_rr_i`` carries. The count clears on a pick of the thread and when it
goes inactive.

A thread is resolving when ``alu0_rr_i``, rks_iq's issue register of ALU0,
holds its branch, JAL or JALR. That uop is in EX, and resolves, in the next
cycle, which is the cycle in which the order is used. ``resolving_o`` is
registered with the order and shows the active threads that it puts last for
resolving, so a starved thread past its ``IQ_SIZE`` demotions is not among
them.

Every window lasts exactly W cycles and adds each cycle's integer occupancy to
the thread's accumulator. The window length and both thresholds are latched
at the window start and judge that window, so a WINDOW write takes effect at
the next window and a threshold write at the decision after it. The first
window after reset is ``WINDOW_RESET`` cycles long. The two products are
formed by shift and add, two threshold bits a cycle, in window cycles 0 to 3,
and the decision is registered at the end of window cycle 4 with that cycle's
enable and active set. The pairwise ranks of the accumulators of the last
window are registered in window cycle 0, the lower thread winning a tie, and
in window cycle 4 the candidate is the thread that they put ahead of every
other thread active in that cycle. Every decision also writes a record of the
thread it suspended, or an empty record, which a clear of SUSP_EN leaves
alone, and a candidate that matches the record is not suspended. ``susp_o``
is that flop, and rks_disp reads it in the same cycle, so the first blocked
pick is in window cycle 5, the cycle in which STATUS first shows the
suspension. The cycle numbering seen at the ports is
given in the Interface specification, section Thread suspension. A decision
suspends no thread unless at least two threads are active in window cycle 4.
A suspension is not ended by a later change of the active set, so a thread
suspended before a repartition stays suspended to the end of its window, even
when it is then the only active thread or is no longer active.

Free lists (rks_free)
~~~~~~~~~~~~~~~~~~~~~

Each bank picker takes the lowest-numbered free register of its bank from the
bitmap as it stood at the start of the cycle. Picks enter the queue in bank
order up to the room left after the cycle's pops, so a register freed in a
cycle can be picked from the next cycle. After reset the queue holds the eight
registers that follow the committed ones, in ascending order.

The limits are registered. They are computed at the end of each cycle from
the next-state queue count and from the free count and occupancy after that
cycle's pops but before its frees, with the promise of that cycle's pick as
the last mux level. The spare count of each thread is formed from the flops,
and the cycle's pops then lower it: fully for the popping thread, and for every
other thread only by the pops beyond the reserve the popping thread still
needed. In the cycle after the active set changes both limits are zero. A
commit slot that reports a trap frees nothing.

An RN1 group whose thread is squashed in that cycle (``squash_i``, with the
group's thread from ``rn1_tid_i``) is ignored: the queue does not advance and
the occupancy does not change. Its registers stay at the queue head, so the
promise made for the group is dropped at the edge.

Checkpoints (rks_ckpt)
~~~~~~~~~~~~~~~~~~~~~~

``next_id_o`` is the lowest-numbered free checkpoint. It and ``avail_o`` are
registered from the state after the cycle's takes and releases, so a
checkpoint released in one cycle can be taken in the next. A restore releases
the restored checkpoint and every checkpoint whose branch the squash kills,
which includes every younger checkpoint of the owner. The take and the
allocations of an RN1 group whose thread is squashed in that cycle are
ignored. Only the allocations of uops after
the branch in its own group enter the new checkpoint's vector. A walk frees
only registers allocated after every live checkpoint of its thread, so each
walk free clears one bit and lowers the count of every live checkpoint of that
thread by one. rks_rob sends no walk free for a thread in its restore cycle.
``restore_mask_o`` is a flop with one bit per thread. It is set for the thread
of the branch in EX in the resolution cycle when that branch mispredicts, has
a checkpoint and is not killed by the squash of that cycle, so it names the
thread of ``restore_o`` in exactly the restore cycle. The assertion
``a_restore_mask`` checks that.

Issue queues (rks_iq)
~~~~~~~~~~~~~~~~~~~~~

A uop with a queue port that reaches DS but writes no entry, because it
carries a front-end exception or is squashed in that cycle, is counted in the
next cycle's ``iq_release_o``. A killed entry still requests in the squash
cycle and can be selected. The select then drives its single-cycle wakeup, but
the issue register and the multiply, divide and load wakeup pipes do not take
it. Each pipe stage drops a killed uop from its next state, while a wakeup
already on the last stage in the squash cycle is still sent. The divider and
the FP divider stay busy after a squash of their divide, for the cycles given
in `Shared ports and wait bounds`_. A cancelled multiply keeps the ALU2 write
slot it claimed, and its reissue claims a new one. Loads that write x0, and AMO, LR and SC, take no shadow slot.

The requests read neither ``ld_clear_i`` nor ``ld_cancel_i``, because both
reach every source of every entry and arrive late through that fan-out. A part
that needs an empty load-dependency vector requests when its vector has no
bit outside the resolving slot, the slot that ``shadow_alloc_o`` gave a load
three cycles before. rks_iq follows each allocation through two flops, drops
it when a squash kills the load, and each queue registers the slot one cycle
ahead. The LSU answers every live load at its fixed latency, so the resolving
slot is always cleared or cancelled in its cycle, which the assertion
``a_resolving_slot_resolves`` checks. After the select, a part is dropped
when its vector keeps a bit that the cycle does not clear, and a single-cycle
ALU uop or a multiply only when the bit is cancelled. A dropped part is taken
by neither the issue register nor a pipe, sends no wakeup and waits again. Its
ALU2 or FP1 write slot, its divider time and its lent ports stay unused, as
for a killed part. The wakeup of a select is gated from per-entry flags in the
same AND-OR as the select itself, so the entries and the DS ready bits take a
wakeup's vector with neither mask applied, and the vectors of late wakeups are
not read.

A source needs a register-file port unless it is x0, unused by its part, or
sure to come from the bypass. A source is sure to come from the bypass when an
ALU, multiply, divide or load wakeup set its ready bit one or two cycles
before the select, at DS or in the queue, because every such wakeup means a
register write three cycles later (bypass level 1 or 2 in RR). A source made
ready any other way gets a port even if rks_prf later finds it on the bypass.
This includes a source that the scoreboard returns as ready at DS after a
wakeup in the cycle before DS, because the scoreboard does not keep the cycle
of the wakeup.
A part needs at most two integer ports (AMO) and at most three FP ports (FP0
fused multiply-add). The integer ports 2k and 2k + 1 belong to ALU port k and
are read by its sources 1 and 2.

Read ports are lent one cycle ahead. In every cycle *n* − 1, ``rks_iq_read``
decides from flops which ports are lent in *n* and registers the result. The
load, store and FP ports are the ports that borrow (four in the full build,
load and store in the management build). In *n* every select looks only at
these registers:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Meaning in cycle *n*
   * - ``loan_int_q[q]``
     - Integer read ports lent to borrowing port *q*, as a mask of six
   * - ``loan_fp_q[q]``
     - FP read ports lent to borrowing port *q*, as a mask of four
   * - ``lent_q[j]``
     - Integer read port *j* is lent to some borrowing port, so ALU port
       *j* / 2 may not read it
   * - ``hold_q[a]``
     - ALU port *a* lends neither of its integer read ports, because a uop of
       it needed a lent port in *n* − 1
   * - ``short_wait_q``
     - A single-cycle ALU2 uop waited in *n* − 1. ALU2 lends neither of its
       ports, and INT1 selects no multiply
   * - ``first_q``
     - Round-robin pointer over the borrowing ports, reset to the load port
   * - ``victim_q``
     - Round-robin pointer over ALU0 and ALU1, whose busy ports may be lent,
       reset to ALU1
   * - ``keep_q``
     - A load that fit its loan was refused by ``fill_pending_i`` and has not
       been released since (see `Loads refused by fill-pending`_), so the
       load port ranks first for the integer ports. Reset clear

A part of a borrowing port requests in *n* as before, and it is selected only
if its integer needs are no more than the ports in ``loan_int_q`` of its port
and its FP needs no more than those in ``loan_fp_q``. A part that needs no
port fits always. An ALU uop is selected only if it needs neither of its
port's integer read ports that ``lent_q`` marks. The fit is a gate on each
entry's request in front of the age-matrix select, and the select is the
grant, so no part is refused its ports after it. Counting only the sources
that need an integer port, in the order source 1, 2, 3, the k-th such source of a selected
part reads the k-th lowest integer port of its loan, and FP sources likewise. A lent port that the selected part does not read, or a
loan to a port that selects nothing, stays idle for that cycle.

The decision in *n* − 1 uses two estimates of what the queues will request in
*n*. Both are taken from the entries whose parts are ready in *n* − 1 as the
wait bounds define ready (see `Shared ports and wait bounds`_), including
those that the squash of *n* − 1 kills. The ROB-head and store-address rules
therefore apply, so an AMO, LR or SC that waits for its ROB head and a load
that waits for an older store address add no demand. The read-port gate, the
ALU2 and FP1 write-slot gates, the divider gates and ``fill_pending_i`` are
ignored, so a part that these gates hold back in *n* − 1 still counts. Both
count a source as needing a port in *n* unless the
ALU, multiply, divide or load wakeup that set its ready bit was sent in
*n* − 2, so that it is on bypass level 2 in *n*:

- The demand of a borrowing port is the largest integer need and,
  separately, the largest FP need of its ready parts. On the store port
  these include data parts that the address-first rule holds back. A port
  whose demand is FP only has a non-zero demand.
- Integer read port *j* is busy when a ready uop of ALU port *j* / 2 needs it.

``hold_q[a]`` is set at the end of every cycle in which a requesting uop of
ALU port *a*, not killed by the squash of that cycle, needs a port that
``lent_q`` marks, whether or not the port selects another uop, and it is clear
after any other cycle. An integer read port is
free for the decision when it is neither busy nor owned by a held ALU port,
and ALU2 counts as held while ``short_wait_q`` is set. A free port is idle
when no entry of its ALU port that waits for its select reads it and no uop at
DS bound to that ALU port reads it, so no ALU uop can request it in the next
cycle. The queues form the idle mask from their entries and the DS slots, not
from ready bits.

Every borrowing port's loan is formed at once, not one port after another:

#. The first borrowing port with a non-zero demand at or after ``first_q``
   ranks first, and the others follow in port order after it, wrapping
   around. The port order is load, store, FP0, FP1 (load, store in the
   management build). ``first_q`` moves to the port after the first one,
   unless the first port gets none of its integer demand (step 3), in which
   case it ranks first again in the next decision. While ``keep_q`` is set
   and the load port has a non-zero demand, the load port moves to the front
   of the integer order only (see `Loads refused by fill-pending`_).
#. The free integer ports are numbered idle ones first, then the others, each
   group in the order 3, 5, 1, 2, 4, 0. A port
   whose integer demand is *d* and whose higher-ranked ports have a total
   integer demand of *s* gets the free ports numbered *s* to *s* + *d* − 1
   if *s* + *d* is no more than the number of free ports, and no integer port
   otherwise.
#. If the first port's integer demand exceeds the free ports, it gets every
   free port and the ports it still misses from the busy ports of ALU0 or
   ALU1, port 2k before 2k + 1. That ALU port is ``victim_q``, or the other
   one if ``victim_q`` is held. ``victim_q`` then points to the ALU port whose
   ports were not lent. If both are held, no busy port is lent and the first
   port gets no integer port. The busy ports of ALU2 are never lent.
#. Idle ports numbered from the sum of every borrowing port's integer demand
   on are left over and are lent by default, one to each borrowing port: the
   first to the load port, the next ones to the store port, FP1 and FP0. A
   first port that is short of free ports leaves none over.
#. FP ports are given in the same way over FP ports 0 to 3. A port whose FP
   demand is *d* and whose higher-ranked ports have a total FP demand of *s*
   gets FP ports *s* to *s* + *d* − 1 if *s* + *d* is at most 4, and no FP
   port otherwise.
#. The FP ports left over are lent by default, in turn to FP0 and FP1 from
   the lowest one, FP0 first. When FP0 got three FP ports for its own demand,
   all of them go to FP1. With no FP demand at all, FP0 gets FP ports 0 and 2
   and FP1 gets ports 1 and 3, so an FP part with at most two FP sources that
   becomes ready in *n* fits in *n* whenever nothing else reads FP registers.

A free port that is not idle and that no demand takes is not lent, so a
waiting ALU uop keeps both of its ports whenever the borrowing ports ask for
nothing. A load, store or FP part that becomes ready in *n* can use an idle
port lent by default in *n*. On the store port the
address-first rule applies to the parts that fit the loan, so a data part that
fits is selected ahead of an address part that does not.

A worked case: a load (base register), a store address part (base register)
and an FP conversion from an integer register are written at DS in *d*, all
with sources ready in the register file, together with three two-source ALU
uops, one on each ALU port, with both sources in the register file. The queues
hold nothing else and ``first_q`` points at the load port.

- In *d* + 1 no integer port is lent, because the decision in *d* saw no
  ready part and the three ALU uops at DS read all six ports. The three ALU uops are selected with their own ports, and the
  three borrowing parts are passed over.
- The decision in *d* + 1 sees all six integer ports busy and a demand of one
  integer port at the load, store and FP1 ports. The load port ranks first
  and gets port 2 (``victim_q`` at ALU1, which then moves to ALU0). No free
  port is left for the store and FP1 ports.
- In *d* + 2 the load is selected and reads port 2. The decision in *d* + 2
  sees no busy port and all six idle. The store port ranks first and gets
  port 3, FP1 gets port 5 and the load port gets port 1. The idle ports 2, 4
  and 0 are left over and go by default to the load, store and FP1 ports.
- In *d* + 3 the store address part reads port 3 and the conversion reads
  port 5. The other lent ports stay idle because no part needs them.

If a fourth two-source ALU uop of ALU1 is also ready from *d* + 1, it is
passed over in *d* + 2 because port 2 is lent, and ALU1 is held from *d* + 3.
Its ports 2 and 3 are busy in the decision of *d* + 2, so the store port gets
port 5 instead, FP1 gets port 1, the load port gets port 4 and, by default,
port 0, and the ALU uop is selected in *d* + 3.

A load, store or FP part issues only with an empty load-dependency vector. A
part selected in the resolution cycle of its last bit and dropped there on a
miss leaves its lent ports idle, like a killed part, and requests again once
the fill wakes its source. An ALU uop issued inside a load shadow has read its
own ports, so a cancel that returns it to waiting changes no loan. It
requests again as a new requester and is counted from the next decision
on. A squash in *n* kills the parts of its thread at the edge. A loan made for *n* from a part that is killed in *n* is still used by its
port's oldest fitting part, possibly the killed one, which the issue register
drops. The decision in *n* still counts the parts that the squash of *n*
kills, so their loans for *n* + 1 go to ports whose entries have left and
stay idle unless another part of the port fits them. The squash therefore
stays out of the loan decision, which reads only the ready bits and part
states of the entries. The rotation of ``first_q`` and the bounds below do not
depend on which parts the demand came from.

Loads refused by fill-pending
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The memory queue applies ``fill_pending_i`` to the load grant after the
age-matrix select (see `Scheduler`_), so a load can hold a loan that fits it
and still not be selected. Without a further rule, an LSU that raised the
input in exactly the cycles in which the load port held its loan could keep a
ready load waiting for ever. This happens, for example, when every integer
read port is busy and the store, FP0 and FP1 ports always have demand, so the
load port holds a loan only in the decisions that rank it first. In this
section a load includes AMO, LR and SC, which issue on the load port and are
refused by the input in the same way.

``keep_q`` prevents this. It is written at the end of every cycle as
follows:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Cycle
     - ``keep_q`` at its end
   * - The load port's age-matrix select found a load that fits its loan
     - ``fill_pending_i`` of the cycle, so set when the load was refused and
       clear when it was selected (even if it was killed or dropped there)
   * - Otherwise, and the load port has no demand in the decision of the
       cycle
     - Clear
   * - Otherwise, and the loans of the cycle were decided with ``keep_q`` set
       and gave the load port its demand
     - Clear, because no load used the kept loan
   * - Any other cycle
     - Unchanged

The input reaches only the multiplexer in front of ``keep_q``, never the
decision itself.

While ``keep_q`` is set and the load port has a non-zero demand, the decision
is kept. The load port then ranks first for the integer ports and gets its
whole integer demand as any first port does (step 3). The other borrowing
ports keep the order that ``first_q`` gives them, behind the load port for
integer ports. The FP ports are ranked as in a normal decision, and the load
port takes none because a load reads no FP register. The first port of that
order is found as in step 1, and ``first_q`` moves past it unless it needed
integer ports and got none of them. A port behind the kept load port that
the free ports cannot serve therefore ranks first in the next decision
without ``keep_q``.

The flag takes effect one decision late. A load refused in *n* sets ``keep_q``
at the end of *n*, the decision of *n* + 1 is kept, and the load port holds a
fitting loan in every cycle from *n* + 2 until a load is selected, apart from
decisions that leave the first port short (at most two in a row). In *n* + 1
the load port holds whatever the decision of *n* gave it. The load is
therefore selected in the first cycle from *n* + 2 on in which
``fill_pending_i`` is low, or in *n* + 1 if it fits then and the input is
low. A cycle with the input low whose loans were kept and gave the load port
its demand always clears ``keep_q``, so two low cycles in a row clear it
unless a kept decision was left short. ``keep_q`` is never set in a cycle
unless the input was high in one of the four cycles before it. The
assertions ``a_keep_ends_on_low`` and ``a_keep_follows_fill`` check these
two rules.

A killed, dropped or cancelled load, and any other change that leaves no load
to use a kept loan, costs one or two kept decisions. The kept loan that finds
no load clears ``keep_q``, and the decision made in that cycle is still kept.

The store, FP0 and FP1 ports lose integer ports to a kept load port only
while the LSU keeps its fills. The interface bounds how long it holds the
input (see Interface, section Load issue and result), and the wait bounds of
store and FP parts skip the cycles that may have been decided this way (see
`Shared ports and wait bounds`_).

An entry whose part is selected leaves the queue if that was its last part
and it is not held in a load shadow. The queues count the entries that leave
per thread, and rks_iq registers the counts as ``iq_release_o``. Entries that
leave without a select (killed, or out of a load shadow) are counted from
their part states alone, because an entry whose parts are all done or held
cannot request. Selected entries are counted from the age-matrix select, and
the load port's entry is added last, gated by ``fill_pending_i``.

Shared ports and wait bounds
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Besides the read ports, five resources are shared by parts that different
selects or queues choose. rks_iq claims each one at select, and a part whose
claim would fail does not request:

.. list-table::
   :header-rows: 1
   :widths: 20 42 38

   * - Resource
     - Claimed by a part selected in *n*
     - The part does not request in *t* while
   * - ALU2 write port
     - Cycle *n* + 3 for a single-cycle uop, *n* + 5 for a multiply,
       *n* + 68 for a divide
     - its cycle is claimed, or it is a multiply and ``short_wait_q`` is set
   * - Divider
     - Cycles *n* to *n* + ``DIV_LATENCY`` − 1, also after a squash
     - it is a divide and the divider is busy
   * - FP port 1 result path
     - Cycle *n* + 5 for a 2-cycle operation, *n* + 23 for a divide or
       square root
     - its cycle is claimed
   * - FP divider
     - Cycles *n* to *n* + ``FPDIV_LATENCY`` − 1, also after a squash
     - it is a divide or square root and the divider is busy
   * - LSU result port
     - Cycle *n* + 7 for a load. A fill takes a cycle that no load claimed
     - ``fill_pending_i`` is high, applied to the load grant after the select

A claim can refuse only a part selected later that needs the same cycle. A
single-cycle ALU2 uop in *t* is refused by a multiply selected in *t* − 2 or a
divide selected in *t* − 65, and a multiply in *t* only by a divide selected
in *t* − 63. Nothing selected before a divide claims its cycle *n* + 68, so a
divide waits only for the divider. On FP port 1 a 2-cycle operation in *t* is
refused only by a divide or square root selected in *t* − 18, and a divide or
square root waits only for the FP divider. Two divides are at least
``DIV_LATENCY`` cycles apart, so in any ``DIV_LATENCY`` cycles a divide claim
refuses a single-cycle uop in one cycle and a multiply in one cycle. FP port 1
behaves the same way with ``FPDIV_LATENCY``. Only the oldest ready FP divide
or square root of the FP queue requests, so a younger one that fits the read
ports never takes the FP divider while an older one waits for its ports. INT1
has no such rule, and every ready integer divide requests. This can cost an
older divide one whole divide, which its wait bound below allows.

Multiplies selected in every cycle, for example three dependent chains that
each select every third cycle, would claim every cycle that a single-cycle
uop needs. One rule of INT1, tied to the read-port loans, prevents it:

#. ``short_wait_q`` is set at the end of every cycle in which a single-cycle
   ALU2 uop is ready and not killed, and INT1 selects no single-cycle uop. A
   single-cycle uop selected in the cycle counts as selected even if the
   squash or a load-miss cancel of that cycle hits it. Ready is defined with
   the bounds below and ignores the write slot and the read ports. While
   ``short_wait_q`` is set,
   no multiply requests, and ALU2 counts as held in the loan decision, so it
   lends neither of its ports. Divides are not held back.
#. ALU2 is never the victim of a loan. Its ports are lent only when they are
   free in the decision: no ready ALU2 uop needs them, ALU2 is not held and
   ``short_wait_q`` is clear.

An ALU2 uop can therefore find a read port lent only in the first cycle in
which it is ready, because the decision of the cycle before did not count it.
All single-cycle uops claim the cycle three after their select, so while the
oldest ready single-cycle uop is refused its write slot, every other one is
refused too.

A worked case: chains A, B and C select multiplies in *c* − 2, *c* − 1 and *c*,
and a single-cycle uop S of another thread is ready from *c* with both sources
in the register file. The cycles *c* + 3 to *c* + 5 are claimed, so S does not
request in *c* to *c* + 2. ``short_wait_q`` is set from *c* + 1, so the next
multiplies of A, B and C, ready in *c* + 1 to *c* + 3, do not request. In
*c* + 3 the cycle *c* + 6 is free and ALU2 lent no port for *c* + 3, so S is
selected. ``short_wait_q`` clears in *c* + 4, and the three multiplies are
selected in *c* + 4 to *c* + 6, oldest first. Every single-cycle uop that
meets the chains moves them back by at most three cycles.

- With a divide selected in *c* − 62 the cycle *c* + 6 is claimed as well, S
  is refused in *c* + 3 too and is selected in *c* + 4. A divide selected
  while S waits takes one cycle of INT1's select and claims a cycle 65 cycles
  later.
- If S became ready in *c* and the decision of *c* − 1 lent port 5, S does not
  fit in *c*. From the decision of *c* its ports are busy, and ALU2 is never
  a victim, so it fits from *c* + 1.
- A squash that kills a chain in the middle drops its queued multiplies at
  the edge. A killed multiply selected in the squash cycle keeps its claim,
  which stays unused. A load-miss cancel of a multiply issued in a load
  shadow returns it to waiting. Its first claim stays, and its reissue claims
  again under the same rule.

The wait of a part is bounded. The table gives, for each kind of part, the
most cycles in a row in which the part is ready, no older part of its port is
ready (killed parts included) and the part is not selected. Ready means that
the part still waits for its select, that its sources are ready and not
cancelled and that the ROB-head and store-address rules are met, ignoring the
write slots, the dividers, ``fill_pending_i``, the read ports and the hold of
branches and jumps in their thread's restore cycle. A part that
was selected, including one held in a load shadow, is not ready until a
cancel returns it to waiting. A part behind older ready parts of its
port waits for those first, and each of them is bounded in the same way. A
cancel or squash that makes the part not ready ends the count, and the count
starts again when the part is ready again. A branch, JAL or JALR in its
thread's restore cycle stays ready, so younger ALU0 uops still wait behind it,
but that cycle also ends its own count. rks_iq_queue counts these cycles
for the part A of every entry, and the assertion ``a_ready_wait_bounded``
checks the bounds of the table.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Waiting part
     - Full build
     - Management build
   * - ALU0 or ALU1 uop
     - 2
     - 2
   * - ALU2 single-cycle uop
     - 4
     - 4
   * - ALU2 multiply
     - 12
     - 12
   * - ALU2 divide
     - ``DIV_LATENCY`` = 66
     - 66
   * - Load, not counting cycles in which it fits its loan and
       ``fill_pending_i`` refuses it
     - ``RR_REFUSE_MAX`` + 1 = 5
     - 3
   * - FP0 part
     - ``RR_REFUSE_MAX`` = 4
     - none
   * - FP1 2-cycle operation
     - 2 x ``RR_REFUSE_MAX`` = 8
     - none
   * - FP1 divide or square root
     - ``FPDIV_LATENCY`` − 1 + ``RR_REFUSE_MAX`` = 23
     - none

Store parts are bounded by the pass-over count below instead, because a ready
address part goes ahead of every older data part. The bounds follow from the
rule above:

- ALU0 and ALU1 uops have no gate but the read ports and the restore-cycle
  hold, and the lent-port bound below allows two cycles between restore
  cycles. A restore cycle *h* ends the count instead of pausing it. A
  pass-over just before *h* holds the ALU port in the decision of *h* only,
  which keeps its ports for *h* + 1. When the same thread restores again in
  *h* + 1 (an older branch that resolves in *R* + 1), the held branch
  requests in neither cycle, so later decisions can lend its ports again and
  it can be passed over twice more.
- Take the oldest ready single-cycle ALU2 uop S, ready from *c*. Its ports can
  be lent only in *c*. After *c* no other single-cycle uop is selected before
  S, because S fits and every single-cycle uop is refused whenever S is. So
  ``short_wait_q`` is set from *c* + 2 at the latest, and from *c* + 1 unless a
  younger single-cycle uop was selected in *c*, in which case no multiply was
  selected in *c*. Multiplies of three of the cycles *c* − 2 to *c* + 1 and one
  divide claim can refuse S, in four of the cycles *c* to *c* + 3, and S is
  selected by *c* + 4.
- In at most five cycles in a row a single-cycle ALU2 uop is ready and INT1
  selects none. From the second such cycle no multiply is selected and from
  the third ALU2 lends no port, so only the multiplies of the first three
  cycles, one divide claim and one divide selected ahead of the oldest waiting
  uop stop it. ``short_wait_q`` is therefore set for at most five cycles in a
  row, and the cycle after such a run has it clear.
- Take the oldest ready multiply M, ready from *c*, with no older ready ALU2
  uop. In a cycle after *c* with ``short_wait_q`` clear it is selected, unless
  a divide claimed its cycle, which happens once. Its ports are lent only in
  *c*. So it is not selected in at most *c*, one run of ``short_wait_q``, the
  claimed cycle and a second run, 1 + 5 + 1 + 5 = 12 cycles.
- Take the oldest ready divide D, ready from *c*. A divide waits for nothing
  but the divider and its read ports, and the ports of D can be lent only in
  *c*. From *c* + 1 D is therefore selected in the first cycle in which the
  divider is free. A divide selected before *c* frees the divider by
  *c* + ``DIV_LATENCY`` − 1. In *c* itself D may miss a port lent by the
  decision of *c* − 1 while a younger divide fits and is selected. That
  divide holds the divider up to *c* + ``DIV_LATENCY`` − 1, and D is
  selected in *c* + ``DIV_LATENCY``. This happens at most once, because no
  younger divide is selected ahead of D once D fits.
- A ready borrowing part adds its demand to every decision, whatever its
  gates, and ``first_q`` ranks its port first in one of any ``RR_REFUSE_MAX``
  decisions in a row. The first port gets its whole demand, so a part ready
  from *c* holds a loan that fits in one of *c* + 1 to *c* + ``RR_REFUSE_MAX``.
  A gate that stops it in that cycle costs another ``RR_REFUSE_MAX`` cycles:
  the claim of an FP divide does so once, and the FP divider is free at the
  latest ``FPDIV_LATENCY`` − 1 cycles after *c* and then stays free for the
  oldest ready FP divide.
- A load refused by ``fill_pending_i`` in the cycle of its fitting loan does
  not count that cycle. ``keep_q`` then gives it a fitting loan in every cycle
  from two cycles later, so it counts at most the one cycle in between, and
  ``RR_REFUSE_MAX`` + 1 in all. The cycles in which it fits and the input
  refuses it are not counted, so the bound says nothing about how long the LSU
  keeps ``fill_pending_i`` high. No load is selected while it is.
- A store or FP part does not count a cycle *c* in which ``fill_pending_i``
  was high in any of *c* − 5 to *c* − 2, because the loans of *c* may then
  have been decided with ``keep_q`` set. Such decisions rank the other ports
  in turn behind the load port, and a port that they cannot serve keeps its
  rank, so the part is served within ``RR_REFUSE_MAX`` of the decisions made
  without ``keep_q``. The stall that the LSU's fills cause is therefore
  bounded by the runs of the input that the interface allows, not by this
  table.

The first port gets its whole demand unless it needs busy ports while ALU0
and ALU1 are both held. It then keeps its rank (step 1). A hold lasts for the
decision after each pass-over, and while both ALU ports are held none of their
ports is lent, so both are clear two decisions later at the latest and the
first port gets its demand then. Such decisions therefore come at most two in
a row. The bounds of the borrowing parts do not count the cycles whose loans
were decided with the first port short in this way (the count pauses), and
``a_ready_wait_bounded`` does the same. Store and FP parts also skip the
cycles that follow a high ``fill_pending_i`` as given above.

The wait of a borrowing part for read ports alone is bounded too. Call a part
passed over in a cycle in which it is its port's oldest requesting part apart
from the read-port gate but is not selected. A part that the squash of the
cycle kills still requests and can be selected, so it counts as an older
requesting part. A passed-over part is ready and
has a non-zero need, so its port has a non-zero demand in every following
decision while the part is waiting, and ``first_q`` ranks each borrowing port
with a demand first at least once in every (borrowing ports) decisions. A part
is therefore passed over at most ``RR_REFUSE_MAX`` = (borrowing ports) cycles
in a row, 4 in the full build and 2 in the management build, apart from
decisions that leave the first port short, which the count skips (it
pauses). A store or FP part does not count
the cycles with ``fill_pending_i`` high two to five cycles before. The count
ends in any cycle in
which the part is not passed over: it does not request (fill pending, write
slot taken, squash, restore hold), or an older part of its port requests,
killed or not. rks_iq_queue
counts this for every part and checks it with the assertion
``a_read_port_wait_bounded``, and the rks_iq testbench counts it for every
part.

The wait of an ALU uop for a lent port is bounded in the same way. A ready uop
makes its ports busy whether or not it requests, and busy ports are lent only
to the first borrowing port, from ALU0 or ALU1, when fewer integer ports are
free than that port needs. A uop is passed over first either because it
became ready after the decision, or because its ALU port was the victim. A
pass-over in *x* holds its ALU port in the decision of *x* + 1, whether or not
the port selects another uop, so none of its ports is lent in *x* + 2. The
loan of *x* + 1 was decided before the hold, so it can lend the port once more
as the victim. A uop is therefore passed over at most two cycles in a row,
and an ALU2 uop at most once. A cycle in which an older uop of the port that
the squash kills is selected is no pass-over, so a uop can wait there and
then be passed over twice, three cycles in all. A killed uop sets no hold. rks_iq_queue checks this with the assertion
``a_alu_lend_wait_bounded``. A dependent ALU uop is selected in the cycle
after its producer whenever it does not need a lent port, so back-to-back
wakeup is kept. Its source from the producer is on the bypass and never needs
a port.

Load-hit speculation (rks_replay)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ld_clear_o`` and ``ld_cancel_o`` leave rks_replay straight from flops, which
it loads with the next cycle's masks, formed from the response of the cycle
and the squashed slots. A slot whose load
the squash kills, including a slot allocated in the squash cycle to a killed
load, is cleared in the next cycle and offered again one cycle later. A hit or
miss is matched to its slot in its arrival cycle, leaving out slots of loads
squashed in that cycle or the one before, because such a slot may be reused
before the resolution and a stale response would clear another load's slot. A
hit or miss resolved in the squash cycle of its load is still driven as
``ld_clear_o`` or ``ld_cancel_o``. The cancel then touches only the load's own
dependency tree, which the squash kills at the same edge. rks_replay offers
the lowest free slot after the cycle's clears and allocation. A held queue
entry, or an entry selected in the cycle, returns to waiting when any source's
load-dependency vector meets the cancel mask, and only those sources become
not ready.

Commit, walk and traps (rks_rob)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A thread offers its leading entries that are written, done, not killed,
without an exception or refetch mark, and not mret or fence.i. A store also
needs its thread's release ready, and a fence must be at the head with no
released store undrained. A trap other than a memory-order refetch takes
commit slot 0, and the threads then take what they offer in turn from a
pointer that advances by one every cycle. A trap slot carries the head's ROB id, PC and cause and no destination or
flags, and every consumer ignores it. mret and fence.i retire in slot 0 in the
cycle their squash is broadcast. ``load`` is set for loads and AMOs, ``store``
for stores only. Entries taken at RN1 cannot retire or trap before their DS
write.

``st_release_ready_i`` settles late in the cycle, so it is kept off the long
commit path. Each thread's offer is formed from the head flops twice, with and
without its stores, and the slots are assigned for every combination of the
threads' ready bits (16 in the full build, 4 in the management build). The
ready bits then select one assignment in front of the commit register and the
head, count, release and CSR updates. Within an assignment, each thread's
first slot is the sum of the offers of the threads ahead of it, saturated at
four, formed for all threads at once rather than thread after thread. The
head, the bank rows of its window, the count, the release and the
outstanding-store count of each thread are precomputed for every retire count,
and the count selects one of them last. A thread always retires a prefix of
its head window, so the store count, FP flags and FP write of every prefix are
formed from the window alone, beside the commit select, and the retire count
picks one for ``st_release_o``, the outstanding-store count and the CSR file.
The committed maps are written from the commit register, one cycle after
retirement. The copy that a trap of cycle *T* reads in *T* + 1 is still
complete, because the thread retires nothing in *T*.

The retire counts leave the commit select into small registers, one per thread
in its CSR file, and minstret adds the registered count one cycle later. A
read of minstret or instret returns minstret plus that pending count, so it is
exact in every cycle. The sum is formed from flops, the count into the low
three bits and their carry selecting between the upper bits and their
increment, and it is also the next value of minstret. The increment is kept in
flops of its own, so no carry chain runs from the pending count to the read
data. It is formed from the sum rather than from the written value, so it is
stale for one cycle after a write of minstret, in which the pending count is
zero. An assertion checks it wherever the pending count is not zero. A write
of minstret replaces the sum, which drops the pending count of the cycle
before. That count belongs to older uops of the thread, because a CSR uop runs
at its head, and an assertion checks that no CSR write meets a retirement of
its thread. A write of minstret also sets a flag that zeroes the next pending
count of the thread, which is the retirement of the writing uop alone because
the write is serializing, so that uop is not counted. The flag clears on that
count or on a trap of the thread. The commit counters of rks_regs count from
``commit_o`` and need no change.

The partition of each thread is held in flops that load at the repartition,
so the head windows, the offers and the commit select start from flops and
not from a decode of the active set. The entries sit in four banks, and the
row of each bank in a thread's head window is held in flops as well, loaded
with the head, so the window read starts at the row muxes. Assertions check
the partition flops against the active set and the row flops against the
head.

Traps start only at a head. At one head the priority is interrupt, exception,
refetch, mret, then fence.i, and among threads the lowest-numbered thread with
a trap due is chosen. ``irq_i`` is registered, and mip shows the registered
lines. An interrupt needs an active thread and a written, live head that is
not a serializing uop, so a thread with no uops takes none until one reaches
its head. A thread being parked takes interrupts until the repartition. mtval
for a load or store fault is the tval of the thread's oldest such completion.

The trap is chosen in cycle *T* from the head entries and the registered
interrupt lines. Its squash record, redirect, cause, PC and tval are
registered at the end of *T*. A thread with a trap due retires nothing in *T*,
so an interrupted head is still the head in *T* + 1. In *T* + 1 the squash and
the redirect are broadcast, the trap takes commit slot 0 unless it is a
refetch, the CSRs take the trap or the mret, ``map_copy_o`` carries the
committed map and the trap walk is requested. The thread of that trap is not chosen again in *T* + 1. When a
mispredict resolves in *T*, nothing of the trap is registered and the head
is chosen again from *T* + 1.

The mispredict record is registered in cycle *R* from ``br_ex_i``, and a branch
that ``squash_o`` of *R* kills forms nothing. Every field of the record and of
the redirect comes from registers of rks_rob or of ALU0's EX stage, and the
mispredict bit is the last select in front of the registers. All threads share
one redirect PC register. In the squash cycle rks_rob ignores completions and
refetch marks of killed entries and the RN1 group of the squashed thread,
whose entries are neither cleared nor added to the tail. A CSR write is dropped
when ``squash_o`` kills its thread in that cycle, and its read data is still
returned. Only a trap can kill a CSR uop, because the uop runs at its head.

Walk requests queue per thread and the lowest pending thread starts first. A
walk starts in the cycle after its squash if the engine is free, and
``walk_busy_o`` drops in the cycle after its last slot. After a trap walk the
tail is set to the head, and ``release_o`` returns every entry when the walk
ends. In the cycle of a trap on the walking thread, its walk slots carry no map
write.

``drain_o`` rises one cycle after a thread-enable change. The partitions change
when every thread's ROB is empty, no RN1 group is present and no walk is
pending or running. The counts are registered with ``commit_o``, so the
repartition is decided in the cycle in which the last retirement is on
``commit_o``, or later in the first cycle with ``walk_busy_o`` low.
``active_o``, ``part_o``, heads and tails change together in the next cycle.
An all-zero request keeps thread 0 active, and inactive threads report base
0. mstatus.FS resets to off, and becomes dirty when an FP
destination retires, when non-zero fflags accumulate, or on a write to fflags,
frm or fcsr.

Each thread's FS-off bit and frm are driven from the CSR flops on
``fp_csr_o``. At DS, rks_rob and rks_iq both apply ``fp_illegal()`` of
``rks_pkg`` to every uop with these flops: an FP instruction while FS is off,
or one that rounds with a reserved static or dynamic rounding mode, is written
into the ROB done with an illegal-instruction exception, and rks_iq writes no
queue entry for it and releases its reservation. Serialization makes the
flops exact for the uop: every write of mstatus, frm or fcsr is made by a CSR
uop at its head, and its thread renames nothing after it until it commits. In
builds without FP, FS never leaves off, so every FP instruction traps there.
The FP uops of those builds are found by register class, because rename
clears the valid bits of FP registers.

Register read and bypass (rks_prf)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Operand ``a`` is the rs1 value, ``b`` the rs2 value (zero without a source)
and ``c`` the sign-extended immediate. FP ports get their three sources in
``a``, ``b`` and ``c``. Bypass level 1 is chosen in RR when a wakeup carried the
tag two cycles earlier, so every wakeup must mean a write three cycles later
(consumers of killed producers die with them). Bypass level 2 is chosen when a
write port writes the register in the RR cycle. Late wakeups are sent in the
write cycle, so their consumers read the register file.

A source is read from the port that rks_iq wrote into ``rd`` of the issue
register, so the read address is a mux of issue-register fields and no
arbitration lies in front of the register-file read. The operand select takes
bypass level 1, then level 2, then the read port. A source that rks_iq judged
sure to come from the bypass has no port, and the assertion
``ReadPortGiven`` checks in every RR cycle that such a source is found on the
bypass, for every uop that the squash and the load-miss cancel of that cycle
do not kill. Nothing is refused in RR.

Both register files and the operand mux are built of identical bit slices, so
that each slice can be synthesized and laid out as a part of its own. Every
slice holds ``SLICE_W`` bits (16 in every build) of the data word, and XLEN
must be a multiple of it. ``rks_prf_regfile`` decodes the write enable of every
register and write port once and gives the enables and the read addresses to
all of its slices. ``rks_prf_opnd`` decodes each registered operand select
once into a one-hot pick of the sources below and gives it to all of its
slices. A slice registers its bits of the read-port and write-port values at
the end of RR and, in EX, ORs the picked source into each operand. No pick
gives zero. The slices move no flop across a cycle boundary, so the timing of
this page holds unchanged.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Each instance holds
   * - ``rks_prf_regfile_slice``
     - XLEN / ``SLICE_W`` per register file
     - Its bits of every register, every read port and every write port
   * - ``rks_prf_opnd_slice``
     - XLEN / ``SLICE_W``
     - Its bits of the RR flops of every read port and write port, and of
       operands ``a`` and ``b`` of every port and ``c`` of the FP ports

The sources of an operand are the integer read ports, the integer write ports
(bypass level 2), the FP read ports and FP write ports where the build has FP,
and the four WB flops (bypass level 1). Operand ``c`` of the integer ports is
the immediate and is not formed in the slices.

The FP ports register ``rm`` resolved with ``fp_rm()`` from the thread's frm
on ``fp_csr_i``. A load of size ``MEM_W`` into an FP register is NaN-boxed on
its way into the load WB flop, so the bypass and the register file see the
boxed value.

A store completes in the cycle after its address response when its data part
has already issued, or when the response carries an exception. Otherwise it
completes through a one-a-cycle picker, lowest SQ index first. A result already
in the load or FP WB flop in the squash cycle is still written and reported.
Its register is dead and rks_rob ignores the completion.

Execute (rks_exu)
~~~~~~~~~~~~~~~~~

The load-shadow cancel applies to a uop in EX and to the two internal
multiplier stages, not to the WB flop. A squash drops a uop in EX, in every
multiplier stage and in the divider from the next state, so the uop writes
nothing afterwards. A uop already in its WB flop in the squash cycle is still
written and completed. A divide killed in EX still starts the divider, which
runs its full latency without a result, as rks_iq expects. A uop with an
exception writes no register. The divider runs its EX cycle, 64 iterations and
one sign-fix cycle, and accepts a new divide in the last cycle of the previous
one. EX only registers the operands. A negative divisor is added instead of
subtracted, and a negative dividend is negated in the first iteration, so that
no carry chain follows the operand bypass.

The multiplier has three stages with at most one 64-bit add each. In EX it
forms the sixteen 16 x 16 digit products, each reduced to a sum and a carry row
with no final add. The second stage compresses those rows and the sign
corrections to two and adds the low half. The third adds the high half and
selects the result into the WB flop.

Replay models
~~~~~~~~~~~~~

``make model`` checks two Murphi models with rumur. The message model has two
threads with one load each, three dependents and two shadow slots, with no
timing. It assumes the LSU answers only after the speculative wakeup and fills
only after the miss. The pipeline model runs the timing of this page with one
load port and two slots. It allows one RR refusal per load and one squash per
run and places fills in any free result cycle. It leaves out fill-pending,
multiplies, divides, stores and FP, contention between dependents, uops with
two load-dependent sources other than the one described below, and the reuse
of LQ indices or ROB ids after a squash. Both check that no uop reads an
unwritten register or completes with wrong data, that each uop completes
once, that no stale load-dependency bit remains, that each slot is held by
one live load, and that every live uop eventually completes.

The pipeline model selects as `Load-hit speculation and replay`_ states. Its
select reads the ready bits, the load-dependency vectors and the resolving
slot, the masks of the cycle drop a selected dependent behind the select, a
dropped dependent sends no wakeup, and no receiver masks the vector of a
wakeup. It also checks that the resolving slot is cleared or cancelled in its
cycle, that no wakeup carries a bit of its cycle's masks and that no dependent
is selected while its load waits for the fill. By start state the first
consumer of one load also reads the other load, as if both loads belonged to
one thread whose squash point lies after the other load and its consumer, so
that one uop can be cancelled once for each load. That case needs the fill to take the first free result
cycle, which can be the resolution cycle of its miss. The model first let a
fill go only from the cycle after, which left the second cancel out of
reach, so the fill may now take the resolution cycle. The message model has
no select cycle, and a dropped select is the same as no select there, so it
was left as it was.

Synthesis
---------

Every synthesis run uses the stock OpenROAD flow scripts on ASAP7 with one
configuration (``syn/config.mk``) and one constraint file (``syn/rks.sdc``).
The flow maps at the slow corner with its ABC speed script against the 2.5 ns
clock, and OpenSTA checks setup at the slow corner and hold at the fast corner.
Before placement only data pins are timed, because the reset net has no buffer
tree yet.

A unit is synthesized flat apart from its parts. A part is an instance of one
of the storage, queue and bit-slice modules in ``RKS_PARTS``. It gets a flat
run of its own with the parameters of that instance and is a black box in the
unit's run. Its module is named after the source module and the instance path,
so ``u_int0`` of rks_iq becomes ``rks_iq_queue_u_int0``. The unit and its parts
are mapped ``NUM_CORES`` at a time. OpenSTA then links their netlists under the
unit and times them against the unit's port budgets, so the paths between a
part and the rest of the unit are timed end to end.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parts in the full build
   * - rks_prf
     - ``rks_prf_regfile_slice`` (``g_slice[0..3].u_slice`` of ``u_rf_int``
       and of ``g_rf_fp.u_rf_fp``), ``rks_prf_opnd_slice``
       (``u_opnd.g_slice[0..3].u_slice``), ``rks_prf_ready`` (``u_ready_int``,
       ``g_ready_fp.u_ready_fp``)
   * - rks_iq
     - ``rks_iq_queue`` (``u_int0``, ``u_int1``, ``u_mem``, ``g_fp.u_fp``)
   * - rks_rob
     - ``rks_rob_entries`` (``u_entries``), ``rks_rob_cmap`` (``u_int_cmap``,
       ``u_fp_cmap``)
   * - rks_rename
     - ``rks_rename_buffer`` and ``rks_rename_map``, one of each per thread
   * - rks_ckpt
     - ``rks_ckpt_vec`` (``u_int_vec``, ``g_fp.u_fp_vec``)

Logic is not optimized across the ports of a part. A constant that the unit
drives into a part, or a part output that the unit leaves unread, keeps its
logic in the part's netlist, so the area of a split unit can be higher than
that of the same unit synthesized whole.

Synthesizing a unit
~~~~~~~~~~~~~~~~~~~

A unit whose logic changed is synthesized alone at full size before it lands.
Point ``FLOW_HOME`` at the flow scripts and run, from the repository:

.. code-block:: sh

   NUM_CORES=2 syn/synth.sh full rks_<unit>

On a shared machine, put your lock or batch command in front, as in
``<lock> env NUM_CORES=2 syn/synth.sh full rks_<unit>``. Nothing else is
needed for the parts. The script copies ``rtl/`` before it starts, so you can
go on editing, and writes to ``build/syn/full_rks_<unit>/``. Run the
management build with ``mgmt`` in place of ``full``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``results.txt``
     - The figures below, one per line, ending in ``status complete``
   * - ``designs.rpt``
     - Cells, area, flops and Yosys peak memory of the unit and of each part
   * - ``timing/``
     - Summary, worst setup and hold paths and violators of the linked unit
   * - ``flow.log``, ``flow_<part>.log``
     - Flow output of the unit run and of each part run

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - ``synth_minutes``, ``synth_peak_mb``
     - Wall time of reading and mapping, and the largest Yosys peak of any run
   * - ``parts``
     - Number of parts split off
   * - ``total_cells``, ``total_area_um2``, ``flops``, ``latches``
     - Sums over the unit and its parts, black boxes left out
   * - ``check_problems``, ``logic_loops``, ``memories``, ``flow_warnings``
     - Sums of the flow's check problems, logic loops, inferred memories and
       warning lines
   * - ``initial_values``
     - Registers with an initial value in the RTL, which the flow would drop
   * - ``setup_wns_ps``, ``setup_tns_ps``, ``setup_violations``
     - Setup slack of the linked unit at the slow corner
   * - ``hold_wns_ps``, ``hold_tns_ps``, ``hold_violations``
     - Hold slack of the linked unit at the fast corner
   * - ``check_setup_lines``, ``sta_loops``
     - Lines in OpenSTA's ``check_setup`` report, and the loop lines among
       them

A unit run gives each port half the cycle, so a path that passes through a
unit with no flop fails in the unit run and is checked only in the linked
build.

Synthesizing both builds
~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` runs ``syn/build.sh``, which synthesizes every unit of both
builds and ``rks_top`` with the units as black boxes, and then
``syn/link.sh`` for each build. ``link.sh`` reads every netlist that the unit
runs list, times the linked build and writes ``build/syn/<build>/summary.txt``.
No single run holds a whole build. Point ``FLOW_HOME`` at the flow scripts
before you start.

.. list-table::
   :header-rows: 1

   * - Script
     - What it does
   * - ``syn/build.sh [BUILD ...]``
     - Runs every unit and top of the builds in parallel, then
       ``syn/link.sh`` for each build
   * - ``syn/synth.sh BUILD TOP``
     - Synthesizes one unit (or the top) and times it alone against the unit
       budgets
   * - ``syn/link.sh BUILD``
     - Times one build linked and writes its summary

OpenSTA links the netlists of the top, the units and their parts and times
them as one design, setup at the slow corner and hold at the fast corner.
Paths between units are timed end to end against the block's port
constraints. At the ports of ``rks_top`` the neighbours get 40% of the cycle
on each side. In a unit run every port gets half the cycle on each side, so
the two units on a path add up to one period. The RN0 pick is split 60% for
``rks_disp`` and 40% for its receivers, and the rename-buffer needs, which
leave ``rks_rename`` from flops, get 15% on the ``rks_rename`` side. A path
through a unit with no flop on it gets no time in the unit runs. The unit
runs are a guide for designers, and the linked run is the check.

The number of unit runs at a time is the smallest of ``nproc``, the available
memory divided by ``RKS_SYN_JOB_GB`` (4 GB unless you set it) and
``RKS_SYN_JOBS`` if you set it, because Yosys and ABC run one thread each. A
unit run maps the unit and its parts ``NUM_CORES`` at a time (2 unless you
set it). On a shared machine you can set ``RKS_SYN_LAUNCH`` to a command that
is put in front of every run, such as a lock wrapper.

Yosys peaks between 150 and 450 MB for most designs and near 1 GB for
rks_rob. rks_prf is built of 16-bit register-file and operand-mux slices and
two scoreboards, all split off as parts, so its unit run no longer holds the
whole datapath. Nearly all of the time is ABC. On an eight-core machine
shared with layout runs and simulations (load average 12 to 20), with
``NUM_CORES=2``, the longest full-size unit runs took 32 minutes for rks_iq,
28 for rks_rob, 21 for rks_prf and 11 for rks_ckpt, and every other unit took
under 10 minutes. OpenSTA needed 6.2 GB and 3 minutes for the linked full
build (1.56 million cells), so the builds are linked one after the other.

Each build's ``summary.txt`` gives the worst setup and hold slack of the
linked design, cells and area per unit and in total, the share of rks_alloc
against its limit of 3% of the full build, and the ten worst setup paths with
their start and end units. The target fails on a failed run, a missing
netlist or report, a unit left unlinked or a line it cannot read. A missed
slack or area limit is marked in the summary and does not fail it.

Linked figures
~~~~~~~~~~~~~~

The figures below are from ``make synth`` on the RTL of this revision. Every
unit and part was synthesized alone at full size with ``syn/synth.sh``,
``rks_top`` with the units as black boxes, and ``syn/link.sh`` timed each
build as one design. The units were run as ``syn/build.sh`` runs them, two
at a time with ``NUM_CORES=2`` (``RKS_SYN_JOBS=2``), on an eight-core machine
that also ran layout, gate-level checks and simulations, and the two builds
took 94 minutes. The last change of synthesized logic is in rks_disp. The
run was made before one change to an assertion of rks_disp inside ``ifndef
SYNTHESIS``, which synthesis leaves out. The
requirement is 400 MHz with the
SDC's 100 ps setup uncertainty, and the allowance for wire delay asks for
250 ps of slack on top of it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full build
     - Management build
   * - Worst setup slack, slow corner
     - +296.2 ps (met, allowance met)
     - +370.0 ps (met, allowance met)
   * - Setup TNS, violating endpoints
     - 0 ps, none
     - 0 ps, none
   * - Worst setup path
     - Walk state of rks_rob into the restore counts of rks_ckpt
     - Partition register of rks_rob into the restore counts of rks_ckpt
   * - Worst hold slack, fast corner
     - -14.7 ps, 256 endpoints, TNS -3,592 ps (inputs into flops)
     - -14.7 ps, 110 endpoints, TNS -1,546 ps (inputs into flops)
   * - Total cells, area
     - 1,564,543 cells, 182,875.9 um2
     - 639,308 cells, 77,485.9 um2
   * - rks_alloc share of area
     - 0.37% (limit 3%)
     - 0.51% (the limit applies to the full build)

Hold is missed only at top-level inputs that feed a flop directly (``irq_i``
into rks_rob among them). The SDC's minimum input delay is already below the
library's fastest clock-to-output, so these paths are left to hold repair in
layout. The 250 ps allowance is not checked against a layout of the whole
block (see `Layout results`_).

The ten worst paths of the full link run from rks_rob, into the restore
counts of rks_ckpt and inside rks_rob into its commit records (+319.8 ps).
Before this revision the worst path ran from the ROB head register into the
commit records (+276.9 ps full) and from the INT1 payload into the MEM ready
bits (+440.4 ps management). The logic on these paths did not change, so the
differences come from the mapping of rks_rob as a whole.

The per-unit figures below are from each unit alone, with every port given
half the cycle. A path that passes through a unit with no flop therefore
shows as a miss there, such as rks_iq at -1,050 ps from ``restore_mask_i`` to
``wakeup_o`` and rks_rob at -748 ps from ``csr_req_i`` to ``csr_rsp_o``. Such
paths are timed end to end in the linked run, where they meet, and the unit
layout runs take their port budgets from it. In the linked run the worst path
that starts and ends in rks_rob has +319.8 ps. In the last unit run before R8-9 was
fixed, the worst flop-to-flop path of rks_iq alone started at the FP divider
count, because every queue decoded the write-slot gate of every port.

.. list-table::
   :header-rows: 1

   * - Unit
     - Full cells
     - Full area (um2)
     - Full WNS / TNS (ps)
     - Full hold (ps)
     - Management cells
     - Management area (um2)
     - Management WNS / TNS (ps)
     - Management hold (ps)
   * - rks_prf
     - 546,829
     - 61,266.6
     - -864.8 / -226,967
     - -14.1
     - 157,346
     - 18,120.1
     - -719.1 / -217,192
     - -14.1
   * - rks_rob
     - 376,673
     - 43,079.3
     - -748.4 / -46,103
     - -14.7
     - 127,106
     - 15,665.0
     - -666.8 / -40,634
     - -14.7
   * - rks_iq
     - 228,909
     - 29,464.0
     - -1,049.7 / -2,635,957
     - +4.4
     - 163,315
     - 20,735.4
     - -1,004.9 / -1,838,253
     - +6.8
   * - rks_rename
     - 219,693
     - 24,560.9
     - -587.0 / -246,944
     - +7.5
     - 89,735
     - 10,120.7
     - -561.2 / -123,894
     - +4.9
   * - rks_ckpt
     - 111,095
     - 14,534.5
     - -226.8 / -818
     - +4.1
     - 40,873
     - 5,329.7
     - -201.1 / -760
     - +2.8
   * - rks_exu
     - 44,184
     - 5,444.3
     - -1,248.0 / -119,988
     - -14.7
     - 44,640
     - 5,481.5
     - -1,184.6 / -115,572
     - -14.7
   * - rks_disp
     - 16,058
     - 1,845.7
     - -1,134.9 / -68,972
     - -13.1
     - 6,257
     - 732.0
     - -974.0 / -20,466
     - -13.1
   * - rks_free
     - 10,537
     - 1,264.2
     - -381.1 / -16,521
     - -7.8
     - 3,556
     - 412.9
     - -277.7 / -3,191
     - -7.9
   * - rks_alloc
     - 5,068
     - 676.0
     - +253.2 / 0
     - +2.8
     - 2,853
     - 396.2
     - +355.1 / 0
     - +3.1
   * - rks_regs
     - 4,473
     - 594.1
     - +571.5 / 0
     - +5.6
     - 2,677
     - 362.3
     - +528.0 / 0
     - +3.8
   * - rks_replay
     - 956
     - 138.7
     - +733.3 / 0
     - +11.5
     - 890
     - 122.9
     - +714.0 / 0
     - +11.5
   * - rks_top
     - 68
     - 7.7
     - none
     - none
     - 60
     - 7.1
     - none
     - none

Layout
~~~~~~

Neither shipped build fits one layout run on the flow, so ``make pnr`` lays
out the layout build (``rks_layout.f``). It is ``rks_top`` from the same
source with every unit, the whole pipeline and FP, at reduced sizes:

- Two threads, so that the thread pick, the ROB partition and the reserve rule
  still have two threads to act on.
- 31 renamed integer registers per thread, so that the testbench can run
  ordinary compiled programs on the netlist.
- 72 integer and 72 FP registers. A shared pool of 10 and 8 registers is the
  smallest that is a multiple of the four picker banks and at least the depth
  of the pre-pick queue.
- A 16-entry ROB (8 entries a thread with both threads active), four
  checkpoints (three a thread), four entries in every issue queue and rename
  buffer, and four LQ and SQ entries a thread.

The window range and every latency are those of the full build, because they
change only counter widths.

The layout build is still far above 40,000 cells, the size past which a
block is laid out at reduced sizes or unit by unit. Most of its cells are read
and write ports at 64 bits (the register file read muxes and bypass network,
the rename maps, the ROB payload and the issue-queue payload), which shrink
little with the entry counts. It is therefore laid out unit by unit: every
unit of ``RKS_UNITS`` is placed and routed alone, from the same
``syn/config.mk`` and ``syn/rks.sdc``. ``rks_top`` itself is only wiring
between the units and is not laid out. `Layout results`_ gives the counts.

One flow run must stay within about 18 GB and three hours, which is about
50,000 cells on ASAP7 (``RKS_PNR_MAX_CELLS``). Detailed route takes most of
both. rks_exu (44,307 cells) took 87 minutes and peaked at 12.4 GB on three
threads, and a part of about 10,000 cells takes about 25 minutes and 4 GB. A
unit within that size, counted with its parts, is laid out
flat. A larger unit is laid out hierarchically with the flow's ``BLOCKS``
option. Each of its parts (the modules of ``RKS_PARTS`` that ``make synth``
already splits off) is placed and routed alone up to M5, and the flow's
abstract step writes its LEF abstract and one timing model per corner from the
routed part. The unit is then laid out with its parts as macros, timed with
those models, and its M6 power straps reach the M5 grid of each part. A run
that would still be above the limit is refused, and the unit fails.

A part is named after its module and a digest of its elaborated body
(``syn/blackbox.tcl``), so every instance with the same parameters refers to
one part, which is synthesized, placed, routed and hardened once and placed as
a macro as many times as the unit has instances of it. The digest is taken
with the private names numbered afresh and the source locations left out, and
a submodule counts by its own digest. rks_prf therefore has five parts for its
14 instances: the 16-bit slice of the integer register file (four instances,
about 22,500 cells each in the layout build), the slice of the FP register
file (four, about 15,400), the slice of the operand mux (four, about 4,800,
see `Register read and bypass (rks_prf)`_) and the two scoreboards
(``rks_prf_ready``, about 24,700 each), with about 13,100 cells in the rest of
the unit. The two checkpoint vectors of rks_ckpt are one part. The rename maps
and buffers of the two threads differ in their ``THREAD`` parameter, and the
four issue queues in their port parameters, so each is a part of its own.

A unit run takes its port delays from the linked timing of the whole layout
build. ``syn/budget.tcl`` links the synthesized netlists of the top, the units
and their parts in OpenSTA, with the constraints of ``rks_top``, and writes
one file a unit and a part. Each input port gets the arrival of its net in
the linked design as its maximum input delay, and each output port gets the
period, less the setup uncertainty, less the required time of its net, as its
maximum output delay. A unit run therefore sees at its ports the slack of the linked
design, also on a path that passes through a unit with no flop on it (such as
``squash_i`` to ``pick_o`` in rks_disp or ``ex_opnd_i`` to ``br_ex_o`` in
rks_exu), which half of the period on each side would leave with no time. A
delay is capped at half of the period, because before layout a net that fans
out to thousands of flops has no buffer tree. A port that no instance has on a
timed path in the linked design, such as an output read only by assertions or
an input tied to a constant, gets a false path in the run, because nothing in
the block samples it. With half of the period there, as before, an issue queue
failed setup by 658 ps at ``replay_o``, which only a cover property reads.

The port delays of a layout run count from the clock at the unit's first flop
by name (``-reference_pin``), so that after clock tree synthesis they follow
the unit's own insertion delay at each corner, as a neighbour's flops would
in the whole block. A fixed 120 ps latency on a virtual port clock matched
the slow corner, but at the fast corner, where the unit's tree is about
45 ps, it asked every output to hold about 75 ps longer than the whole block
needs. The flow's repair after global route would have met that with hold
buffers that the block does not need, so it stays skipped. The minimum delays
stay as in ``make synth`` (20 ps into an input, -10 ps at an output),
measured from the same pin.

Running the layout
^^^^^^^^^^^^^^^^^^

``make pnr`` runs ``syn/pnr.sh``:

#. ``syn/build.sh layout`` synthesizes the units, their parts and the top of
   the layout build as ``make synth`` does, and ``syn/link.sh`` times them
   linked (``build/syn/layout/summary.txt``). The step is skipped when the
   netlists are newer than every file in ``rtl/``.
#. ``syn/budget.tcl`` writes the port delays of every unit and part from the
   linked netlists to ``build/pnr/budgets``, unless they are newer than the
   synthesis summary.
#. Each unit is planned flat or hierarchical from the cell counts of its
   synthesis (``build/pnr/plan.txt``), and a unit with a run above
   ``RKS_PNR_MAX_CELLS`` is refused.
#. The stock flow takes every part of a hierarchical unit from its netlist
   through route and the abstract step (``generate_abstract``), with
   ``DESIGN_NAME`` set to the part and the part's budget file as
   ``RKS_BUDGET_SDC``. A part with several instances gets, at each port, the
   worst delay of its instances.
#. The stock flow takes each unit from its netlists (the unit and its parts
   as listed in its ``netlists.txt`` when flat, the unit alone with
   ``BLOCKS`` set to its parts when hierarchical), given as
   ``SYNTH_NETLIST_FILES`` with ``DESIGN_NAME`` set to the unit and its
   budget file as ``RKS_BUDGET_SDC``, through floorplan, placement, clock
   tree synthesis, global and detailed route and the final report, in
   ``build/pnr/rks_<unit>``. A hierarchical unit waits until its parts are
   hardened, and is given up when one of them fails.
#. The part and unit runs of all named units share ``RKS_PNR_JOBS`` slots
   (2 unless you set it) on ``NUM_CORES`` cores each (3 unless you set it).
   Whenever a slot is free, the ready run with the longest chain starts: a
   part ranks by its own cells and the cells of the rest of its unit, a flat
   unit by its cells, and a hierarchical unit by its own cells. Run
   ``make pnr`` again to resume every unit and part after its last completed
   step.
#. ``syn/pnr_figures.py`` reads the reports of every unit and part and prints
   one row for each to ``build/pnr/figures.txt``. It fails on a missing
   report, a missing figure or a line it cannot parse, so a unit that did
   not finish or was refused fails the run.

You can name units on the command line (``syn/pnr.sh replay regs``) to lay
out only those. Several such calls can share the output folder, and each
prints the figures of every unit planned there so far. ``RKS_PNR_SYN`` points
the script at the unit netlists of another synthesis folder, laid out as
``build/syn``, and then nothing is synthesized. ``RKS_PNR_DIR`` moves the
output from ``build/pnr``. ``RKS_PNR_PARTS_ONLY=1`` hardens the parts of the
hierarchical units and stops there, so that you can run a unit itself later,
when the machine has room for it.

The layout build sets these flow variables in ``syn/config.mk``:

.. list-table::
   :header-rows: 1

   * - Variable
     - Value
     - Reason
   * - ``PRE_FLOORPLAN_TCL``
     - ``syn/pnr_synth.tcl``
     - Writes the slack of the synthesized netlist under the same budgets to
       ``1_corners.rpt``, before the floorplan step resizes anything
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr_corners.tcl``
     - Writes the worst and total negative setup and hold slack of each
       corner and the number of routed and unrouted nets to
       ``6_corners.rpt``, from the final parasitics
   * - ``SKIP_INCREMENTAL_REPAIR``
     - 1
     - Bounds the run time. Setup and hold are repaired after placement and
       clock tree synthesis.
   * - ``SKIP_LAST_GASP``
     - 1
     - Bounds the run time of the repair
   * - ``HOLD_SLACK_MARGIN``
     - 10 (ps)
     - Hold is repaired after clock tree synthesis only, and the routed
       wires took up to 7 ps from the hold slack estimated there
   * - ``RKS_PNR_MAX_CELLS``
     - 50000
     - Largest run, for about 18 GB and three hours on two cores
   * - ``PDN_TCL``, ``MAX_ROUTING_LAYER`` (part runs, ``RKS_MACRO=1``)
     - The platform's block grid, M5
     - Leaves M6 and M7 to the unit, whose grid straps the part's M5 grid
   * - ``MACRO_PLACE_HALO`` (hierarchical units)
     - 2 2
     - Keeps pin access free around each part
   * - ``WC_LIB_FILES``, ``BC_LIB_FILES`` (hierarchical units)
     - The cell libraries and each part's model of that corner
     - The flow's ``BLOCKS`` option lists one model a part
       (``<part>_typ.lib``) for every corner. ``syn/pnr.sh`` links it to the
       model of ``CORNER`` (WC), and each corner reads its own model instead.

Every unit and part must meet every criterion of the table below, and the
run fails when any misses one or did not finish, once all rows are printed.

.. list-table::
   :header-rows: 1

   * - Figure
     - Read from
     - Pass when
   * - Cells, cell area, utilization
     - ``6_report.json`` (final metrics)
     - Reported only
   * - Worst setup and hold slack of corners WC and BC
     - ``6_corners.rpt``
     - 0 or more at both corners
   * - Setup and hold TNS of each corner
     - ``6_corners.rpt``
     - Reported only
   * - Router DRC violations
     - ``5_route_drc.rpt``, checked against ``5_2_route.json``
     - None
   * - Routed and unrouted signal nets
     - ``6_corners.rpt``
     - No unrouted net, and at least one routed
   * - Setup slack at WC of the synthesized netlist, and the setup slack
       lost from it to the final report (the cost of wires and the clock
       tree)
     - ``1_corners.rpt`` and ``6_corners.rpt``
     - Reported only
   * - Run time and peak memory
     - Elapsed time and peak memory of every flow log
     - Reported only

The only timing exceptions are the false paths of a layout run's ports that
have no timed path in the linked design (see the port budgets above). The SDC
gives every data port a minimum and a
maximum delay, and the reset input is timed as a data input.

Layout results
^^^^^^^^^^^^^^

The layout build synthesized and linked from the RTL of this revision gave
517,701 cells (61,236.0 um2), with +539.2 ps of setup slack at the slow corner
and -14.7 ps of hold slack at the fast corner (inputs into flops, 248
endpoints). The synthesis took 23 minutes with three unit runs of one design
each, on an eight-core machine that also ran ``make synth``. ``syn/pnr.sh
disp`` then laid out rks_disp from budgets of that link, in one slot of three
threads, on a machine that also ran ``make synth`` and testbench builds.

The rows of rks_alloc and the rks_rob parts, marked as an earlier netlist,
come from the layout build of an earlier revision (517,642 cells, +539.2 ps).
Only rks_disp and assertions, which synthesis leaves out, have changed since,
so their RTL is the same. They were laid out in two slots of three threads, on
a machine that also ran ``make synth``, ``make gate``, CI and testbench builds.
The other rows come from an earlier netlist, 517,213 cells with +560.2 ps,
whose synthesized logic of those units is the same. Those runs
took budgets that gave a port with no timed path half of the period, which is
stricter than the false path that ``syn/budget.tcl`` now writes for it. They
ran on an eight-core machine that also ran ``make gate``, two-core CI runs and
testbench builds: two slots of three threads on six cores at first, and from
the small units on, runs of two threads on four cores. Slack is in picoseconds. The synthesis column gives
the worst setup slack at WC of the synthesized netlist under the same budgets,
before the floorplan step, and the lost column gives that slack less the slack
after route, which is what wires and the clock tree cost. Minutes and GB are
the summed wall time of the flow steps of the run and the largest peak memory
of any step.

.. list-table::
   :header-rows: 1

   * - Unit or part
     - Cells
     - Area (um2)
     - Util. (%)
     - WC setup
     - WC setup TNS
     - BC hold
     - WC hold
     - BC setup
     - DRC
     - Unrouted
     - Synthesis setup
     - Lost
     - Minutes
     - Peak GB
   * - rks_exu, flat
     - 46,186
     - 5,588.0
     - 46.2
     - +449.4
     - 0.0
     - +2.8
     - +5.1
     - +983.7
     - 0
     - 0
     - +771.7
     - 322.3
     - 87
     - 12.4
   * - rks_free, flat
     - 6,668
     - 737.5
     - 47.9
     - +71.5
     - 0.0
     - +11.1
     - +31.4
     - +651.4
     - 0
     - 0
     - +179.8
     - 108.3
     - 26
     - 2.5
   * - rks_disp, flat (this revision)
     - 4,953
     - 545.8
     - 48.3
     - +746.4
     - 0.0
     - +10.7
     - +21.7
     - +953.2
     - 0
     - 0
     - +862.7
     - 116.3
     - 21
     - 2.3
   * - rks_alloc, flat (earlier netlist)
     - 3,669
     - 430.0
     - 49.3
     - +1,115.4
     - 0.0
     - +9.6
     - +25.6
     - +1,220.9
     - 0
     - 0
     - +1,068.0
     - -47.4
     - 5
     - 2.1
   * - rks_rob part ``rks_rob_entries_a9b7ddd5`` (earlier netlist)
     - 34,308
     - 4,037.6
     - 41.3
     - +366.1
     - 0.0
     - +10.8
     - +27.6
     - +584.8
     - 0
     - 0
     - +512.9
     - 146.8
     - 102
     - 11.0
   * - rks_rob part ``rks_rob_cmap_1b63d9ed`` (earlier netlist)
     - 6,019
     - 658.7
     - 40.6
     - +1,466.4
     - 0.0
     - +12.4
     - +20.8
     - +1,889.0
     - 0
     - 0
     - +525.8
     - -940.6
     - 32
     - 2.7
   * - rks_rob part ``rks_rob_cmap_642ff06c`` (earlier netlist)
     - 5,241
     - 580.6
     - 44.3
     - +1,412.2
     - 0.0
     - +4.4
     - +4.9
     - +1,811.0
     - 0
     - 0
     - +583.4
     - -828.8
     - 17
     - 2.6
   * - rks_regs, flat
     - 3,512
     - 403.9
     - 51.0
     - +544.6
     - 0.0
     - +8.6
     - +21.1
     - +890.9
     - 0
     - 0
     - +665.1
     - 120.5
     - 14
     - 3.6
   * - rks_rename part ``rks_rename_buffer_49317015`` (one instance)
     - 11,732
     - 1,370.3
     - 50.9
     - +389.3
     - 0.0
     - +14.9
     - +36.3
     - +910.7
     - 0
     - 0
     - +803.2
     - 413.9
     - 24
     - 3.8
   * - rks_rename part ``rks_rename_buffer_942d87c3`` (one instance)
     - 10,745
     - 1,323.8
     - 45.7
     - +328.4
     - 0.0
     - +10.7
     - +26.5
     - +866.5
     - 0
     - 0
     - +796.5
     - 468.1
     - 25
     - 4.1

Every row meets every criterion. A negative lost figure means that the
flow's repair left more slack than the synthesized netlist had. rks_exu, laid
out flat at 44,307 cells, is the first large unit routed here. Its detailed route took five iterations
(9,429, 1,163 and 837 violations after the first three) and most of its 87
minutes, and it peaked at 12.4 GB on three threads. rks_free and rks_regs
were laid out again on that netlist. rks_ckpt (flat,
+375.4 ps WC setup, +14.4 ps BC hold) and rks_replay (flat, +1,005.4 ps,
+13.4 ps) were laid out on an earlier netlist of the layout build. The RTL of
rks_ckpt has not changed since, and rks_replay gained only assertions, which
synthesis leaves out, so they were not run again. Wires and the clock tree
cost rks_exu 322.3 ps and the two hardened rename buffers 413.9 and 468.1 ps,
more than the 250 ps that the linked synthesis keeps for them, although every
path still meets.

The first settings of the part runs failed: at the unit's 45% utilization a
rename map ended global route with 3 overflowing edges of 328,000 on its four
routing layers (M2 to M5), and the smaller rename buffer had 2,147 pins for
2,140 places on its edge. A part now gets 40% utilization and a layer capacity
adjustment of 20% (``syn/config.mk``). ``rks_rename_buffer_49317015`` had
passed at the first settings, and ``rks_rename_buffer_942d87c3`` passed when
it was run again by hand at the new ones. Four part runs were stopped
in detailed route, the first on three threads and the other three on two
threads each, sharing four cores:

.. list-table::
   :header-rows: 1

   * - Part
     - Settings
     - Violations after each iteration
     - Detailed route so far
   * - ``rks_rename_map_671cc057``
     - 40% utilization
     - 13,799, 7,145, 6,261
     - 45 minutes, 5.1 GB
   * - ``rks_rename_map_6c7dde9b``
     - 30% utilization
     - 12,595, 5,827
     - 23 minutes, 5.1 GB
   * - ``rks_prf_regfile_slice_c61d12eb`` (four instances)
     - 40% utilization
     - 11,915, 2,484
     - 23 minutes, 7.2 GB
   * - ``rks_iq_queue_ebd7fa99``, with the false paths above
     - 40% utilization
     - 5,628, 1,191
     - 12 minutes, 4.9 GB

The synthesized netlist of that issue queue had +894.9 ps of setup slack at WC
under its new budgets, against -658.0 ps under the old ones.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Plan
     - Furthest step
   * - rks_rename
     - 86,857
     - hierarchical: two map parts of 11,302 and 11,197 cells, two buffer
       parts of 9,703 and 8,651, rest of the unit 46,004
     - both buffers hardened; both maps stopped in detailed route; the unit
       not started
   * - rks_rob
     - 59,545
     - hierarchical: entry part, two map parts, rest of the unit
     - all three parts hardened (rows above); the unit run around them
       stopped in clock tree synthesis, when hold repair reached the flow's
       buffer limit after 4,910 buffers, with 2,257 endpoints short by up to
       192.7 ps at the fast corner (trap and redirect registers of rks_rob)
   * - rks_iq
     - 58,130
     - hierarchical: four queue parts of 12,182 to 12,519 cells, rest of the
       unit 8,797
     - one queue stopped in detailed route; the others and the unit not
       started
   * - rks_prf
     - 233,324
     - hierarchical: five parts for 14 instances, an integer register-file
       slice of 22,506 cells and an FP slice of 15,351 (four instances each),
       an operand slice of 4,832 (four) and two scoreboards of 24,824 and
       24,596, rest of the unit 13,148
     - one scoreboard stopped at the start of detailed route, when the
       machine ran short of memory, and the integer slice stopped in detailed
       route; the other parts and the unit not started

``make pnr`` therefore does not pass. No hierarchical unit has been routed
around its macros yet. The hold shortfall of the rks_rob run is far above the
-14.7 ps of the linked synthesis, so it points at the clock of the unit run
against the clock models of its parts rather than at the RTL. It was not
investigated further. The run-size limit of 50,000 cells held for rks_exu
(12.4 GB), and the rest of rks_rename (46,004 cells) is the largest run still
to come.

Gate-level checks
^^^^^^^^^^^^^^^^^

``make gate`` runs ``dv/gate/run_gate.py`` on the synthesized netlist of the
layout build, once ``make pnr`` has synthesized it. A cell check compares the
Liberty function of every cell type in the netlist with the flow's Verilog
model of the cell. The reset check runs the unit netlists in Icarus with the
ASAP7 cell models of the flow from unknown state, and every control output must
be known in reset and after it. The top-level test ``gate_two`` runs in
Verilator on the netlist flattened to the Liberty functions of its cells,
checked commit by commit against the reference model. Verification, Gate-level
checks, gives the procedure and figures.

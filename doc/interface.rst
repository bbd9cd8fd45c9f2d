Interface
=========

This page specifies everything you see at the ports and registers of
``rks_top``. Every field type named here is defined in ``rks_pkg``. All ports
are synchronous to the rising edge of ``clk_i``. Outputs are driven from flops
unless a row says otherwise, and inputs are sampled at the end of the cycle in
which they are valid.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - The only clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset, asserted asynchronously and deasserted synchronously
       to ``clk_i`` outside the block

The block has one clock domain and one reset. While ``rst_ni`` is low:

- every valid output (``ld_valid_o``, ``st_valid_o``, ``fp_valid_o``,
  ``redirect_o[t].valid``, ``lsu_squash_o.valid``, ``cmt_valid_o``,
  ``wb_trace_o[i].valid``) is low, ``st_release_o`` and ``dec_credit_o`` are
  zero, ``pready_o`` and ``pslverr_o`` are low,
- no input transfer is accepted: decode slots, load and store results, drains
  and APB transfers are ignored.

In the first cycle after reset every thread owns ``RB_DEPTH`` decode credits,
every thread is active, the integer map of thread *t* maps x\ *i* to physical
register *t* x 31 + *i* - 1 (FP map likewise from register 0), all other
registers are free, every ready bit is set and every register of the
register map (section Registers) has its reset value. Register file data is not reset.
Decode slots, APB transfers and every other input are accepted from the first
cycle after reset.

The testbench's front end, LSU and FP models must be reset together with the
block: a result for a load issued before reset is never returned after it.

Decode queue
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``dec_valid_i[s]``
     - in
     - 4 x 1
     - Slot *s* carries a uop
   * - ``dec_uop_i[s]``
     - in
     - 4 x ``dec_uop_t``
     - The uop, tagged with its thread
   * - ``dec_credit_o[t]``
     - out
     - threads x ``RB_CNT_W``
     - Credits returned to thread *t* this cycle

Uops of one thread arrive in program order. Within a cycle, slot order is
program order for slots of the same thread. Any mix of threads may share the
four slots.

The front end starts with ``RB_DEPTH`` credits per thread after reset, spends
one per uop it presents, and adds ``dec_credit_o[t]`` each cycle. It never
presents a uop of a thread with no credit. The block returns a credit when the
uop leaves the rename buffer, when a squash of the thread empties the buffer,
and for a slot it drops. ``dec_credit_o`` is registered, so no path runs from
the decode slots to it.

In the cycle in which ``redirect_o[t].valid`` is high, slots of thread *t* are
dropped and their credits come back in the next cycle. Slots of other threads
in that cycle are accepted.

Fields of ``dec_uop_t``:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``tid``
     - Thread
   * - ``pc``, ``rvc``
     - Address of the instruction, and set for a 16-bit instruction
   * - ``insn``
     - Instruction bits (16-bit instructions zero-extended), used as mtval of
       an illegal-instruction trap
   * - ``uclass``, ``op``
     - Class (``uop_class_e``) and the operation, read through the enum of the
       class: ``alu_op_e``, ``br_op_e``, ``mul_op_e``, ``div_op_e``,
       ``amo_op_e``, ``csr_op_e``, ``sys_op_e``, ``fp_op_e``. Loads and stores
       use ``size`` and ``usign`` and ignore ``op``
   * - ``word``
     - W-form integer operation (result sign-extended from bit 31), or
       double-precision FP operation. For ``FP_CVT_F_F`` it gives the
       destination format (set for fcvt.d.s)
   * - ``size``, ``usign``
     - Memory access size and zero-extending load. For ``FP_CVT_X_F`` and
       ``FP_CVT_F_X`` ``size`` is ``MEM_W`` for a 32-bit and ``MEM_D`` for a
       64-bit integer, and ``usign`` is set for the unsigned forms
   * - ``rm``
     - FP rounding-mode field of the instruction (bits 14:12), 7 for the
       dynamic mode
   * - ``src1``, ``src2``, ``src3``, ``dst``
     - Architectural registers with class. An integer register 0 is read as
       zero and never written, whether it is sent as a valid register 0 or as
       not valid. A register that is not valid must be sent with class
       ``RC_INT``, because the management build finds FP instructions by class
   * - ``imm_valid``, ``imm``
     - ``imm_valid`` is set when the second ALU operand is ``imm``
       (sign-extended to 64 bits): the register-immediate ALU forms, LUI and
       AUIPC. For shifts ``imm`` holds the shift amount only. Branches and JAL
       carry their offset in ``imm``, JALR, loads, stores and AMOs their
       displacement, and ``imm_valid`` is ignored for them. For CSR uops
       ``imm[11:0]`` is the CSR address and ``imm[16:12]`` the zimm of the
       immediate forms (then ``imm_valid`` is set and ``src1`` is not valid)
   * - ``pred_npc``
     - Predicted address of the next instruction
   * - ``exc_valid``, ``exc_cause``
     - Front-end exception (instruction access fault, illegal instruction),
       taken when the uop reaches its ROB head
   * - ``serialize``
     - CSR, fence, fence.i, AMO, LR, SC, mret, ecall, ebreak and wfi
   * - ``ckpt_req``
     - Conditional branch or JALR

Redirect
--------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``redirect_o[t]``
     - out
     - threads x ``redirect_t``
     - Fetch of thread *t* restarts at ``pc``

``redirect_o`` is driven from flops. It is valid for one cycle, the
squash cycle of the thread. The front end drops every uop of the thread it
holds in that cycle and may present correct-path uops from the next cycle.
Causes: ``RDR_MISPREDICT`` (correct target), ``RDR_TRAP`` (mtvec),
``RDR_TRAP_RET`` (mepc after mret), ``RDR_FENCE_I`` (the instruction after
fence.i) and ``RDR_REFETCH`` (the load named by a memory-order violation). At
most one thread is redirected a cycle.

A mispredicted branch resolves in cycle *R* and the redirect is valid in
*R* + 1. A front end that presents correct-path uops in *R* + 2 gets them
renamed in *R* + 4 if the thread has a free checkpoint and the first uop's
registers and entries can be admitted in *R* + 3. A register can be admitted
for it in *R* + 3 when the registers released up to *R* + 1 (by commits shown
on the commit trace up to *R* + 1 and by the restore itself), less those taken
by groups picked up to *R* + 2, leave at least one beyond the reserves that
the other active threads still lack (four less each one's destinations in
flight, when positive). The four-cycle bound applies when the first uop has
no destination or such a register is free. With the pool empty, a thread that
holds more than its reserve waits for a release, as in Rename progress, and a
register released in cycle *c* can be admitted from *c* + 2.

In the squash cycle *R* + 1 of a restore, ALU0 selects no branch, JAL or JALR
of the thread and takes the oldest other ready uop of any thread instead. The
held uops can be selected again in *R* + 2, so no older branch or jump of the
thread resolves in *R* + 3. When the first correct-path group is admitted only
after *R* + 3, each cycle in which an older branch or jump of the thread
resolves can delay it by a cycle while another thread can rename, because a
group picked in the resolution cycle of a branch of its own thread is
discarded if that branch mispredicts. Other threads lose no rename cycle and
no register to a group of the mispredicting thread that the squash discards.

A trap is chosen at the thread's ROB head in cycle *T*, and its redirect is
valid in *T* + 1. A completion with an exception reported in cycle *c* can be
chosen in *c* + 1, so its redirect comes in *c* + 2 at the earliest. The same
holds for a change of ``irq_i`` in *c*, because the lines are registered.

Load-store unit
---------------

Squash
~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``lsu_squash_o``
     - out
     - ``lsu_squash_t``
     - Drop the thread's LQ entries from ``lq_tail`` and SQ entries from
       ``sq_tail`` up to the current tails

It is valid in the cycle after the squash cycle, one thread a cycle. The LSU
drops those entries, including a load or store part issued in the same cycle
or earlier, and returns no result, fill or response for them afterwards. The
block does not hold back a load or store part in the squash cycle itself, so a
part of a killed uop can be issued in that cycle. ``lsu_squash_o`` of the next
cycle covers it.
``lq_none`` or ``sq_none`` set means nothing of that queue is dropped.
Otherwise ``lq_tail`` is the thread's LQ tail after the squash, and the LSU
drops every entry of the thread whose distance from the thread's LQ head is at
least that of ``lq_tail``. The LQ head is the entry after the youngest load of
the thread to commit (a commit-trace slot whose ROB id is that of a live LQ
entry), or entry 0 after reset. A thread can hold all 16 entries of its LQ, so
when ``lq_none`` is clear and ``lq_tail`` equals the LQ head, every LQ entry of
the thread is dropped, including entries to which no load has been issued yet.
The SQ works the same way from its oldest unreleased entry. A released store
is never dropped: after a trap ``sq_tail`` is the entry after the last
released store.

Load issue and result
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``ld_valid_o``, ``ld_req_o``
     - out
     - 1, ``load_req_t``
     - Load or AMO issue. Always accepted
   * - ``ld_rsp_valid_i``, ``ld_rsp_i``
     - in
     - 1, ``load_rsp_t``
     - Hit, miss or fill
   * - ``ld_fill_pending_i``
     - in
     - 1
     - The LSU holds a fill it cannot place
   * - ``ld_viol_valid_i``, ``ld_viol_i``
     - in
     - 1, ``load_viol_t``
     - Memory-order violation of a load

The address is ``base + sign-extended imm``. ``lq_idx`` is the load's LQ entry,
``sq_idx`` the SQ entry of the youngest older store of the thread when
``sq_any`` is set. That store may have drained since. An AMO, LR or SC issues
on this port with ``amo`` set and its second operand in ``amo_operand``.

Exactly four cycles after an issue in cycle *c*, the LSU returns in *c* + 4
either ``LD_HIT`` with the data (sign- or zero-extended to 64 bits), or
``LD_MISS``. A load whose matching older store has not yet issued its data part
is answered ``LD_MISS``. An exception (misaligned, access fault) is reported in
that response as ``LD_HIT`` with ``exc_valid``, ``exc_cause`` and ``tval`` (the
address), and the load gets no fill.

A load with an FP destination (flw, fld, c.fld and c.fldsp) issues on
this port like any other load, with ``pdst.rclass`` set to ``RC_FP``. For a
load of size ``MEM_W`` into an FP register the block writes the low 32 bits of
the returned data with the upper 32 bits set to ones (NaN-boxing), whatever
extension the LSU applied. A ``MEM_D`` load writes all 64 bits.

The block uses the LQ entries of a thread in order and issues a load to an
entry only after the previous load there has retired or been squashed, so the
LSU may treat an entry as free when a new load is issued to it. An AMO, LR or
SC takes an LQ entry and no SQ entry, is not a store in the commit trace and
is not released: the LSU performs it when it is issued, which happens only at
the thread's ROB head. Every missed load is later answered once with
``LD_FILL`` and its data, in a cycle in which no hit or miss is due, that is,
four cycles after a cycle with ``ld_valid_o`` low. While the LSU holds a fill
it raises ``ld_fill_pending_i``. A load selected before the input rose still
issues, but none is selected while it is high, so with the input high in cycle
*c*, ``ld_valid_o`` is low in *c* + 3 at the latest, and the fill can go out four
cycles after that idle cycle.

The LSU must raise ``ld_fill_pending_i`` only while it holds a fill, and must
lower it once the fills it holds are placed, without waiting for any store or
FP issue. With the input high from *c*, the first fill can go out in *c* + 7
and one more in each following cycle, so a run of the input with *k* fills
held lasts at most 7 + *k* cycles, plus one cycle for each fill that arrives
during the run. Progress of every issue port depends on this rule.

In the rest of this section a load includes AMO, LR and SC. When the input
refuses a load whose read ports are lent to it in that cycle, the load port
ranks first for the integer read ports from the second cycle after the
refusal. This ends when a load is selected, when the load port has no ready
load, or after a cycle in which the load port held its integer read ports
that way and no load used them. The held load is selected in the first cycle
with the input low from the second cycle after the refusal on, unless ALU
uops hold the read ports it needs (at most two cycles in a row). Its wait bound
in the microarchitecture document (Shared ports and wait bounds) does not
count the cycles in which the input refuses it with its read ports lent.
While the load port ranks first, store and FP uops that read integer
registers get only the integer read ports that the load leaves, and FP read
ports are shared as usual. Their bounds do not count a cycle *c* in which the
input was high in any of *c* − 5 to *c* − 2, so the wait of a store or FP
issue while the LSU places fills is bounded by the runs of the input given
above.

The LSU returns one result a cycle. A hit and a fill never meet on the port,
and which of two pending fills goes first is the LSU's choice.

A load, store part or FP uop whose operand comes from a load can be selected
in the cycle in which the block learns whether that load hit, which is five
cycles after the load's own issue. On a miss it is dropped before it reaches
its port, so ``ld_valid_o``, ``st_valid_o`` or ``fp_valid_o`` stays low in the
cycle it would have taken, even when a younger uop of that port was ready.

When a store of another thread makes a younger load return older data than an
older load of the same address, the LSU raises ``ld_viol_valid_i`` with the
younger load's thread and LQ entry, no later than the result cycle of the older
load. The block flushes that thread from the
load when the load reaches its ROB head and redirects fetch to the load with
``RDR_REFETCH``. The load retires when it reaches its head again.

Store issue and release
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``st_valid_o``, ``st_req_o``
     - out
     - 1, ``store_req_t``
     - Address part (``data_part`` low) or data part of a store. Always
       accepted
   * - ``st_rsp_valid_i``, ``st_rsp_i``
     - in
     - 1, ``store_rsp_t``
     - Response to an address part, four cycles after it
   * - ``st_release_o[t]``
     - out
     - threads x 3
     - Number of thread *t*'s oldest stores released at commit this cycle
   * - ``st_release_ready_i[t]``
     - in
     - threads x 1
     - The LSU accepts releases of thread *t*. Must come from a flop
   * - ``st_drain_i[t]``
     - in
     - threads x 1
     - One SQ entry of thread *t* has been written to memory and is free

The address and data parts of one store issue in either order. The address
part carries ``base`` and ``imm``, the data part carries ``data`` in its low
bits. The data part of an FP store (fsw, fsd) carries the whole 64-bit FP
register, and the LSU stores its low ``size`` bytes, so fsw stores bits 31:0
as they are, boxed or not. The response reports an exception (misaligned, access fault) with the
address in ``tval``. A store completes in the block when its address response
has come without exception and its data part has issued, and it commits as a
store release. Stores are released in program order per thread.
``st_release_o`` in cycle *X* carries the stores that retired in *X* - 1, which
they did only if ``st_release_ready_i[t]`` was high in *X* - 1. With the ready
high, the LSU must accept up to four releases of the thread. A
released store can no longer be dropped.

FP pipes
--------

Full build only.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``fp_valid_o[p]``, ``fp_req_o[p]``
     - out
     - 2 x (1, ``fp_req_t``)
     - Issue to FP port *p*. Always accepted
   * - ``fp_rsp_valid_i[p]``, ``fp_rsp_i[p]``
     - in
     - 2 x (1, ``fp_rsp_t``)
     - Result of port *p* at its fixed latency

Port 0 takes add, subtract, multiply and the fused multiply-adds with a
latency of 4 cycles, pipelined. Port 1 takes the other operations with a
latency of 2 cycles, pipelined, and divide and square root with a latency of
20 cycles, one at a time: a divide or square root is requested at least 20
cycles after the previous one, so it may meet the previous result in its
request cycle. A request in cycle *c* is answered in *c* + latency. The block never issues to port 1 so that two results would
fall in one cycle. Results of uops squashed after issue are still returned by
the pipe and are dropped by the block.

.. list-table:: FP operations
   :header-rows: 1

   * - ``op``
     - Instructions
     - Port, latency
     - Operands
     - Result
     - Rounds
   * - ``FP_ADD``, ``FP_SUB``, ``FP_MUL``
     - fadd, fsub, fmul
     - 0, 4
     - ``a``, ``b``
     - FP
     - yes
   * - ``FP_MADD``, ``FP_MSUB``, ``FP_NMSUB``, ``FP_NMADD``
     - fmadd, fmsub, fnmsub, fnmadd
     - 0, 4
     - ``a``, ``b``, ``c``
     - FP
     - yes
   * - ``FP_DIV``, ``FP_SQRT``
     - fdiv, fsqrt
     - 1, 20
     - ``a``, ``b`` (fdiv), ``a`` (fsqrt)
     - FP
     - yes
   * - ``FP_SGNJ``, ``FP_SGNJN``, ``FP_SGNJX``
     - fsgnj, fsgnjn, fsgnjx
     - 1, 2
     - ``a``, ``b``
     - FP
     - no
   * - ``FP_MIN``, ``FP_MAX``
     - fmin, fmax
     - 1, 2
     - ``a``, ``b``
     - FP
     - no
   * - ``FP_EQ``, ``FP_LT``, ``FP_LE``
     - feq, flt, fle
     - 1, 2
     - ``a``, ``b``
     - integer
     - no
   * - ``FP_CLASS``
     - fclass
     - 1, 2
     - ``a``
     - integer
     - no
   * - ``FP_MV_X_F``
     - fmv.x.w, fmv.x.d
     - 1, 2
     - ``a``
     - integer
     - no
   * - ``FP_MV_F_X``
     - fmv.w.x, fmv.d.x
     - 1, 2
     - ``a`` (integer)
     - FP
     - no
   * - ``FP_CVT_F_F``
     - fcvt.s.d, fcvt.d.s
     - 1, 2
     - ``a``
     - FP
     - yes
   * - ``FP_CVT_X_F``
     - fcvt.w.s, fcvt.wu.s, fcvt.l.s, fcvt.lu.s and the .d forms
     - 1, 2
     - ``a``
     - integer
     - yes
   * - ``FP_CVT_F_X``
     - fcvt.s.w, fcvt.s.wu, fcvt.s.l, fcvt.s.lu and the .d forms
     - 1, 2
     - ``a`` (integer)
     - FP
     - yes

The decoder sends the operation in ``op`` with class ``UC_FP_FMA`` (port 0),
``UC_FP_DIV`` (``FP_DIV`` and ``FP_SQRT``) or ``UC_FP_MISC`` (the rest of port
1), and the result class in ``dst.rclass``. The block writes the result into
the register file of that class, so compares, fclass, fmv.x.* and the
FP-to-integer conversions write the integer file through port 1's integer
write port, and every other operation writes the FP file. A result for
integer register 0 is not written, but its fflags still accrue. fmv.w.x,
fmv.d.x and the integer-to-FP conversions read their ``a`` operand from the
integer file.

.. list-table:: Fields of ``fp_req_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``tid``, ``robid``
     - Thread and ROB id of the uop. The pipe does not need them
   * - ``op``
     - Operation, ``fp_op_e``
   * - ``dbl``
     - Set for double precision, clear for single. For ``FP_CVT_F_F`` the
       destination format
   * - ``rm``
     - Resolved rounding mode, 0 to 4 for an operation that rounds
   * - ``usign``
     - Unsigned integer of a conversion (the WU and LU forms)
   * - ``word``
     - 32-bit integer of a conversion (the W and WU forms), clear for L and
       LU
   * - ``a``, ``b``, ``c``
     - Values of ``src1``, ``src2`` and ``src3``, each read from the register
       file of its class. An absent source reads as zero
   * - ``pdst``
     - Destination register and class. The pipe does not need it

.. list-table:: Fields of ``fp_rsp_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``data``
     - The value to write. A single-precision FP result is NaN-boxed by the
       pipe (bits 63:32 all ones). An integer result is the whole register:
       0 or 1 for a compare, the class mask for fclass, bits 31:0
       sign-extended for fmv.x.w and the W and WU conversions
   * - ``fflags``
     - Exception flags of the operation: NV, DZ, OF, UF, NX in bits 4 to 0

The block passes register values to the pipe unchanged. A single-precision
operand that is not NaN-boxed is therefore the pipe's to treat as the
canonical NaN, as the F extension requires, and fsgnj and fclass of a single
follow the same rule. fmv.x.w, like fsw, moves bits 31:0 unchanged.

``rm`` is the instruction's field, or the thread's frm when the field is 7.
The frm that the block reads is the one that program order gives the uop,
because frm cannot change while an FP uop of the thread is in flight. A CSR uop issues only
at its thread's ROB head, and the thread renames nothing after it until it
commits, so no FP uop of a thread is in flight while a CSR write of that
thread's frm or fcsr is, and every FP uop renamed after such a write sees the
written value. An operation that rounds with the field at 5 or 6, or at 7
while frm is 5, 6 or 7, is never issued and raises an illegal-instruction
exception (see `Thread CSRs`_). For an operation that does not round, ``rm``
is resolved the same way and means nothing to the pipe.

Interrupts
----------

``irq_i[t]`` carries thread *t*'s machine external (bit 2), software (bit 1)
and timer (bit 0) pending lines, level-sensitive. They are shown in mip. An
interrupt that is pending and enabled (mstatus.MIE and the mie bit) is taken
at the thread's ROB head when the head uop is not a serializing uop, in the
order external, software, timer. mepc is the head uop's PC. The head does not
retire in the cycle its interrupt is chosen. A thread takes interrupts while it
is active, including during the drain that parks it, and none while it is
parked.

Thread CSRs
-----------

Each thread has its own machine-mode CSRs, reached by CSR instructions of that
thread. An access to any other address, a write to a read-only CSR (cycle,
instret, mhartid), and an access to fflags, frm or fcsr while mstatus.FS is
off (always so in a build without FP) raise an illegal-instruction exception
with the instruction bits in mtval.

.. list-table::
   :header-rows: 1

   * - CSR
     - Reset
     - Behavior
   * - mstatus
     - 0
     - MIE (bit 3), MPIE (bit 7) and, in the full build, FS (bits 14:13) are
       writable. MPP reads as 3
   * - misa
     - 0x800000000000112D (full), 0x8000000000001105 (others)
     - RV64 with I, M, A, C, and F and D in the full build. Writes are ignored
   * - mhartid
     - thread id
     - Read-only
   * - mtvec
     - 0
     - Direct mode only: bits 1:0 read as zero
   * - mepc
     - 0
     - Bit 0 reads as zero
   * - mcause, mtval, mscratch
     - 0
     - Fully writable. mtval is the instruction bits for an illegal
       instruction, the PC for ebreak, the address for a misaligned or faulting
       access and zero otherwise
   * - mie
     - 0
     - MSIE (bit 3), MTIE (bit 7) and MEIE (bit 11) are writable
   * - mip
     - lines
     - Shows ``irq_i`` in MSIP (bit 3), MTIP (bit 7) and MEIP (bit 11). Writes
       are ignored
   * - mcycle, minstret
     - 0
     - Count every cycle and every retired uop of the thread. cycle and
       instret are read-only copies. A read in cycle *c* counts every uop of
       the thread retired up to *c* - 1, the last of them shown on
       ``cmt_o`` in *c*. A write in *c* sets the value seen from *c* + 1. The
       uop that writes minstret is not counted, and every uop retired after
       it is
   * - fflags, frm, fcsr
     - 0
     - fflags is bits 4:0 and frm bits 7:5 of fcsr. Full build only

FP state
~~~~~~~~

An FP instruction is a uop of class ``UC_FP_FMA``, ``UC_FP_MISC`` or
``UC_FP_DIV``, or any uop with a valid source or destination of class
``RC_FP`` (the FP loads and stores). The block raises an illegal-instruction
exception, with the instruction bits in mtval, for an FP instruction

- while mstatus.FS of its thread is off (0),
- in the management and formal builds, where FS always reads 0, whether or not
  the register is valid in the uop,
- that rounds (see `FP pipes`_) with a reserved rounding mode: the field at 5
  or 6, or at 7 while frm is 5, 6 or 7.

Such a uop is found when it is written into the ROB, never issues, writes no
register and takes its trap when it reaches its ROB head, like a front-end
exception. FS and frm are read there from the thread's CSRs, which hold the
values that program order gives the uop. FS and frm are written only by CSR
uops, which are serializing (traps and mret write other fields of mstatus). A front-end exception
carried by the uop takes precedence and keeps its cause.

mstatus.FS resets to off. A CSR write of mstatus sets it to any of its four
values, and mstatus.SD (bit 63) reads as one while FS is dirty (3). FS becomes
dirty when

- a uop with an FP destination retires (FP loads, FP results of either port),
- non-zero fflags accrue,
- a CSR instruction writes fflags, frm or fcsr.

FP stores, compares, fclass, fmv.x.* and FP-to-integer conversions that raise
no flag leave FS as it is.

The fflags of an FP result are kept with its uop in the ROB and ORed into the
thread's fflags in the cycle in which the uop retires. Flags of uops that do
not retire (squashed, or a trap at the uop itself) never accrue, so fflags
always holds the value of the last write of fflags or fcsr ORed with the flags
of the uops of the thread retired since then. A CSR read of fflags or fcsr sees every older
accrual, because the CSR uop runs only at its ROB head.

APB
---

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``paddr_i``
     - in
     - 12
     - Byte address; bits 1:0 are ignored
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata_i``, ``pstrb_i``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - Read data, ready and error

The register bank is an APB4 completer on ``clk_i``. The registers are listed
in section Registers.

Thread suspension
-----------------

Windows are counted in cycles of ``clk_i``. Window cycle 0 of the first
window is the first cycle after reset, in which CYCLE reads 0. Every window
lasts the WINDOW value sampled in the last cycle of the window before it (the
first lasts ``WINDOW_RESET`` cycles), and the next window starts in the cycle
after its last cycle. TH_O and TH_IH are sampled in the same cycle. The
integer occupancy of every cycle of window *n*, its last cycle included, goes
into the decision taken for window *n* + 1. That decision judges window *n*
with the TH_O and TH_IH sampled when window *n* began, so the first decision
after reset uses the reset thresholds whatever is written in window 0.

The decision suspends the thread with the highest ACC_LAST (the
lowest-numbered on a tie) among the threads active in the decision cycle,
when all of these hold:

- CTRL.SUSP_EN is set and at least two threads are active,
- 256 x the sum of every thread's ACC_LAST exceeds TH_O x *W* x *P*, where
  *W* is the length of window *n* and *P* is the number of integer registers
  beyond the architectural ones (68 in the full, 34 in the management and 10
  in the formal build),
- 256 x that thread's ACC_LAST exceeds TH_IH x the same sum,
- that thread was not suspended by the previous decision.

Otherwise no thread is suspended. A decision taken while SUSP_EN is clear
suspends no thread, and it is still the previous decision of the next one.
The previous decision is kept when SUSP_EN is cleared and set again between
two decisions, so a thread suspended by one decision is never suspended by
the next.

.. list-table::
   :header-rows: 1

   * - Cycle
     - What you see
   * - Last cycle of window *n*
     - Last occupancy accumulated. ACC_LAST shows window *n* from the next cycle
   * - Window cycle 4 of window *n* + 1
     - The decision is taken with CTRL.SUSP_EN and the active threads of this
       cycle
   * - Window cycle 5 of window *n* + 1
     - STATUS.SUSP_VALID and SUSP_TID show the suspended thread, SUSP_COUNT
       has counted it, and the thread is not picked for rename from this cycle
   * - Window cycle 7 of window *n* + 1
     - First cycle with no group of the thread on the rename trace
   * - Window cycle 4 of window *n* + 2
     - Last cycle of the suspension and of its blocked picks
   * - Window cycle 6 of window *n* + 2
     - Last cycle with no group of the thread on the rename trace

A suspension therefore lasts exactly one window, from window cycle 5 to window
cycle 4 of the next window, and STATUS shows it in exactly the cycles in which
the thread's picks are blocked. A write that clears CTRL.SUSP_EN in an access
phase in cycle *a* ends the suspension from cycle *a* + 2.

Rename progress
---------------

An enabled thread with a uop in its rename buffer renames within its
suspension, if it is suspended, plus ``PROGRESS_BOUND`` cycles, which is
``4 x STARVE_LIMIT + IQ_SIZE`` (80 in the full and management builds, 68 in
the formal build). A suspension lasts one window, so the bound is never more
than one window plus ``PROGRESS_BOUND``. The count starts in the cycle in
which the thread's own needs for that uop can be met: room in its ROB
partition, LQ and SQ and under its queue cap, and for its destination
registers and issue queue either room or fewer held than its reserve. It
restarts after a drain, a ROB walk of the thread, a wait behind its
serializing uop and its squash. With a full pool or queue, a thread that
holds more than its reserve waits for releases first, and that wait is not
bounded here.

Traces
------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``cmt_valid_o[s]``, ``cmt_o[s]``
     - out
     - 4 x (1, ``commit_trace_t``)
     - One slot per retired uop or taken trap
   * - ``wb_trace_o[i]``
     - out
     - ``NUM_WB_TRACE`` x ``wb_t``
     - Every register-file write
   * - ``rename_trace_o``
     - out
     - ``rn1_sum_t``
     - The group renamed in RN1 of the previous cycle: thread, uops, loads
       and stores

The rename trace lets you measure rename latency from the ports. A group shown
in cycle *c* was renamed in *c* - 1. After a mispredict resolved in *R* (redirect
valid in *R* + 1), the first correct-path group of a thread with a free
checkpoint is renamed in *R* + 4 and shown in *R* + 5 when the front end presents
it in *R* + 2.

Commit slots of one thread are in program order, lower slot older. A slot with
``trap`` set reports a trap taken at that uop (``cause`` bit 5 set for an
interrupt), which did not retire. A memory-order refetch shows no commit
slot. The writeback trace shows every write into the register files,
including writes of uops that are later squashed. The
value of a retired destination is the last value written to its physical
register before the uop's commit slot. Integer write ports are indexed ALU0,
ALU1, ALU2, load, FP port 1 (full build), then the FP write ports FP0, FP1 and
load.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A commit frees a register in the same cycle as the free list picks
     - The pick sees the bitmap of the start of the cycle; the freed register
       can be picked from the next cycle
   * - A checkpoint restore of one thread while another thread renames
     - Both happen. The restore writes only the owner's map and ORs bits that
       are not being picked
   * - Fill and hit on the load-result port
     - Never in one cycle (the LSU places a fill only in a free result cycle)
   * - Two commits of one thread in one cycle write one architectural register
     - The younger commit's mapping is kept, the older one's new register is
       freed when the younger commits
   * - APB access during a drain
     - Accepted. A thread-enable write during a drain sets a new target and
       the drain ends at that target
   * - Redirect of a thread and decode slots of that thread in one cycle
     - The slots are dropped and their credits returned
   * - A mispredict resolves in the cycle a trap is chosen
     - The mispredict is broadcast in the next cycle. The trap waits at its
       head and is chosen again from that cycle
   * - Traps of two threads due in one cycle
     - The lower-numbered thread is taken first, the other one waits a cycle
   * - A store release and a drain of one thread in one cycle
     - Both are counted
   * - A CSR write of mstatus, frm or fcsr and an FP uop of the same thread
     - Never in flight together: the CSR uop runs at its ROB head and nothing
       younger is renamed until it commits
   * - fflags accrual and a CSR write of fflags or fcsr of one thread
     - Never in one cycle, for the same reason. Every accrual of an older uop
       is seen by the CSR uop
   * - A single-cycle ALU2 uop and multiplies claim ALU2's write port
     - The uop selected first keeps its cycle. After a cycle in which a ready
       single-cycle ALU2 uop was not selected, no multiply is selected. A
       single-cycle uop with no older ready ALU2 uop is passed over in at
       most four cycles in a row (Microarchitecture, section Shared ports
       and wait bounds)
   * - A 2-cycle result and a divide or square root result on FP port 1
     - Never in one cycle (the block reserves port 1's result cycles at
       select)

Registers
---------

The register bank (``rks_regs``) is an APB4 completer on ``clk_i``. It holds
the policy settings that drive the rename units and shows the occupancy,
suspension and commit counts. Every register is 32 bits wide and sits on a
word address. Address bits 1:0 are ignored. The C header ``rks_regs.h``
gives every offset, field mask and reset value below.

Transfers
~~~~~~~~~

Every transfer completes with zero wait states: ``pready_o`` is high in the
first cycle of the access phase and low in every other cycle. The read data
and the error response are registered at the end of the setup phase, so a read
returns the value that the register held in the setup cycle. A write takes
effect at the end of the access phase, and a read in the setup phase that
follows it returns the new value. ``prdata_o`` is zero outside a read's access
phase and for every write.

A write is refused with ``pslverr_o`` and changes nothing when:

- the address is not in the map,
- the register is read-only,
- the 32-bit write value is outside the register's range, or
- ``pstrb_i`` is not ``4'hF``.

Reads are never refused. A read of an address outside the map returns zero.
``pprot_i`` is ignored.

While ``rst_ni`` is low, ``pready_o``, ``pslverr_o`` and ``prdata_o`` are low
and no transfer is accepted. A transfer interrupted by reset is lost, and a
write in it changes nothing, unless your requester stays in its access phase
across the reset. The transfer then completes one cycle after reset ends, with
one wait state, and a write in it takes effect. You can start a setup phase in
the first cycle after reset.

The counters are 64 bits wide and are read as two words. Read the low word
first: that read also latches the high word of the same cycle, and a read of
the high word returns the latched value. The latch is zero after reset. You can
write either word of a counter. The counter does not advance in the cycle of
the write.

Register map
~~~~~~~~~~~~

Reset values are those of the full build. Where the management build differs,
its value is given in parentheses.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x524B0104 (0x524B0002)
     - Identification and build
   * - 0x004
     - CTRL
     - RW
     - 0x2
     - Suspension and ICOUNT enables
   * - 0x008
     - THREAD_EN
     - RW
     - 0xF (0x3)
     - Requested thread-enable mask
   * - 0x00C
     - WINDOW
     - RW
     - 8000
     - Suspension window in cycles
   * - 0x010
     - TH_O
     - RW
     - 184
     - Overall utilization threshold, 1/256 units
   * - 0x014
     - TH_IH
     - RW
     - 154
     - Highest individual utilization threshold, 1/256 units
   * - 0x018
     - STATUS
     - RO
     - inputs
     - Suspension, drain and active threads
   * - 0x01C
     - FREE
     - RO
     - inputs
     - Free registers of each class
   * - 0x020 + 4 x *q*
     - QUEUE_CAP\ *q*
     - RW
     - 10
     - Per-thread cap of issue queue *q* (0 INT0, 1 INT1, 2 MEM, 3 FP)
   * - 0x030
     - CYCLE_LO
     - RW
     - 0
     - Cycle counter, low word
   * - 0x034
     - CYCLE_HI
     - RW
     - 0
     - Cycle counter, high word as latched
   * - 0x100 + 0x40 x *t*
     - INT_OCC\ *t*
     - RO
     - inputs
     - Integer registers in flight for thread *t*
   * - 0x104 + 0x40 x *t*
     - FP_OCC\ *t*
     - RO
     - inputs
     - FP registers in flight for thread *t*
   * - 0x108 + 0x40 x *t*
     - ACC_LAST\ *t*
     - RO
     - inputs
     - Integer occupancy accumulated over the last window by thread *t*
   * - 0x10C + 0x40 x *t*
     - SUSP_COUNT\ *t*
     - RO
     - inputs
     - Windows in which thread *t* was suspended
   * - 0x110 + 0x40 x *t*
     - COMMIT_LO\ *t*
     - RW
     - 0
     - Retired uops of thread *t*, low word
   * - 0x114 + 0x40 x *t*
     - COMMIT_HI\ *t*
     - RW
     - 0
     - Retired uops of thread *t*, high word as latched

QUEUE_CAP3 exists in the full build only. The per-thread registers exist for
threads 0 to 3 in the full build and 0 and 1 in the management build. Every
other address is outside the map. In the formal build, ID reads 0x524B0002,
THREAD_EN resets to 0x3, WINDOW resets to 16 with the range 8 to 64, and the
queue caps reset to 4 with the range 1 to 4.

Fields
~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - ID
     - 31:16
     - IDENT
     - 0x524B
   * - ID
     - 8
     - FP
     - Set in a build with FP registers
   * - ID
     - 3:0
     - THREADS
     - Number of hardware threads
   * - CTRL
     - 0
     - SUSP_EN
     - Thread suspension enabled. Reset 0, so that a measurement with and
       without suspension runs the same build from reset with only this bit
       changed
   * - CTRL
     - 1
     - ICOUNT_EN
     - ICOUNT thread select enabled; round-robin when clear. Reset 1
   * - THREAD_EN
     - *threads* - 1:0
     - EN
     - Requested enable of each thread. A write starts a drain when the mask
       differs from the active set. STATUS.ACTIVE shows the threads running
   * - WINDOW
     - 16:0
     - WINDOW
     - Window length in cycles
   * - TH_O, TH_IH
     - 7:0
     - TH
     - Threshold in 1/256 units
   * - STATUS
     - 0
     - SUSP_VALID
     - A thread is suspended in this window
   * - STATUS
     - 5:4
     - SUSP_TID
     - The suspended thread
   * - STATUS
     - 8
     - DRAIN
     - A thread-mode change is draining the ROB
   * - STATUS
     - 19:16
     - ACTIVE
     - Threads active now
   * - FREE
     - 15:0
     - INT
     - Free integer registers
   * - FREE
     - 31:16
     - FP
     - Free FP registers, zero in the management build
   * - QUEUE_CAP\ *q*
     - 4:0
     - CAP
     - Entries of queue *q* one thread may hold while two or more threads are
       active. Section Thread enable and drain gives the cycle from which a
       write applies
   * - INT_OCC\ *t*, FP_OCC\ *t*
     - 7:0
     - OCC
     - In-flight destinations; FP_OCC reads zero in the management build
   * - ACC_LAST\ *t*
     - 22:0
     - ACC
     - Sum over the last window of the thread's integer occupancy (21:0 in the
       management build)
   * - SUSP_COUNT\ *t*
     - 31:0
     - COUNT
     - Suspensions since reset

Ranges
~~~~~~

A write outside these ranges is refused. The range applies to the whole
32-bit value, so a write with any bit set above the field is refused as well.

.. list-table::
   :header-rows: 1

   * - Register
     - Range
   * - CTRL
     - 0 to 3
   * - THREAD_EN
     - 1 to 2\ :sup:`threads` - 1
   * - WINDOW
     - 256 to 65,536
   * - TH_O, TH_IH
     - 0 to 255
   * - QUEUE_CAP\ *q*
     - 1 to 16
   * - CYCLE and COMMIT words
     - any value

Counting
~~~~~~~~

The cycle counter counts every clock cycle from the end of reset, so it reads
*k* in a setup cycle *k* cycles after reset ends. COMMIT\ *t* adds, every
cycle, the commit slots of thread *t* that are valid and do not report a
trap. The counters wrap at 2\ :sup:`64`.

Thread enable and drain
~~~~~~~~~~~~~~~~~~~~~~~

A THREAD_EN write whose mask differs from ACTIVE starts a drain when none is
running. For a write whose access phase is in cycle *a*, STATUS.DRAIN reads as
set from *a* + 2, and no group is renamed from *a* + 3 until ACTIVE changes.
ACTIVE shows the target and DRAIN clears from the latest of these cycles:

- *a* + 3,
- the cycle after the last commit slot of the drain,
- the second cycle after the last cycle of a ROB walk in the drain (after a
  trap, or after a mispredict with no checkpoint left).

A thread of the new set can be renamed from the second cycle after ACTIVE
shows the target, whether or not its first uop has a destination register.

For a QUEUE_CAP write whose access phase is in cycle *a*, groups renamed up to
*a* + 2 are admitted under the old cap, and groups renamed from *a* + 3 under
the new cap. The write costs no rename cycle.

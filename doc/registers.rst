.. _registers:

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
write in it changes nothing. You can start a setup phase in the first cycle
after reset. If your requester stays in its access phase across a reset, the
transfer completes one cycle after reset ends, with one wait state.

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
       enabled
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

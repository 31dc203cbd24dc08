Wakatipu-LBIST interface specification
======================================

Wakatipu-LBIST drives the 1,024 scan chains of the accelerator's PE array. It runs
pseudo-random logic BIST sessions from an APB4 register slave or its own scheduler,
compacts every partition's response into a 32-bit MISR, and compares the 16 identical
PE clusters against each other cycle by cycle to name a failing cluster. This document
specifies what is seen at the ports and registers of both builds, fully enough to
verify from. The constant tables (ring generator, phase shifter, compactor columns and
MISR polynomial) are given in the appendix "Constant tables" and are part of this
specification.

Everything except the TAP runs on ``clk_core`` (480 MHz). Shifting runs at one quarter
of that rate by gating one core pulse in four.

Partitions and chains
---------------------

=========================  ========  ==========  =====================================
partition                  index p   chains      chain number at the scan ports
=========================  ========  ==========  =====================================
PE cluster c (0 to 15)     c         60          60c + k, k = 0 to 59
shared                     16        64          960 + k, k = 0 to 63
=========================  ========  ==========  =====================================

A chain's cells are numbered from the scan-out end: cell 0 drives the chain's scan-out
port and cell Lc-1 is fed from its scan-in port, where Lc (1 to 256) is the chain's
length. The session shift length L (register ``SHIFT_LENGTH``) must be at least the
longest chain. The 60 chains of every cluster are the *cluster class*. Chain k of every
cluster receives the same stimulus bit, is masked by the same mask bit and feeds the
same compactor column.

Integration rules
~~~~~~~~~~~~~~~~~

The block relies on these properties of the accelerator and its integration.

* ``rst_core_n`` also resets the accelerator, so a core reset in mid-session leaves no
  partition in scan state.
* Every cluster has the same scan structure (chain lengths, cell order and the cells
  that capture unknown values).
* Every cluster input that comes from the shared partition or another cluster passes
  through an isolation cell on one of the cluster's own chains. Every shared-partition
  input that comes from a cluster passes through an isolation cell on a shared chain.
  While ``lbist_part_iso[p]`` is high, the isolation cells of partition p drive the
  partition's logic from their scan value and ignore the outside value.
* Register-file and buffer macros block their writes while
  ``lbist_part_macro_wblock[p]`` is high and drive known values on their outputs while
  ``lbist_part_macro_hold[p]`` is high.
* The accelerator raises ``acc_lbist_quiesce_ack`` only while ``lbist_acc_quiesce_req``
  is high, and drops it within 16 core cycles after the request falls.
* A session destroys every scan cell. The functional reset at the end of the session
  restores the flops to their reset values, and the driver must reload the
  accelerator's configuration before the next job. Macro contents are kept.
* ``rst_axi_n`` is asserted whenever the interconnect behind the AXI4 read master is
  reset, and only then. It is never tied to ``rst_core_n``, because a core reset must
  leave the count of read beats still owed in place (section "AXI4 read master").

Ports
-----

All ports of the in-system build are in the core clock domain unless marked
asynchronous. Reset values hold while ``rst_core_n`` is low and until the first clock
edge that changes them.

wkl_lbist_insys
~~~~~~~~~~~~~~~

Parameters: ``ACC_OUT_WIDTH`` (default 32) and ``ACC_IN_WIDTH`` (default 32) size the
wrapper cells. ``ACC_OUT_CONTROL_MASK`` marks the accelerator outputs that are control
bits, ``ACC_OUT_SAFE_VALUE`` gives their value while held, and ``ACC_IN_IDLE_VALUE``
gives the values forced on the accelerator's inputs while held. ``MBIST_STAGES`` (0 to 8,
default 2) is the number of register stages on each collar path (section "Round trip").
``AXI_ADDR_WIDTH`` (32 to 64, default 40) is the address width of the AXI4 read master,
written ADDR in the table.

================================  =====  ======  ===============  ==============================================
port                              dir    width   reset value      meaning
================================  =====  ======  ===============  ==============================================
clk_core                          in     1                        core clock, 480 MHz
rst_core_n                        in     1                        asynchronous assert, synchronized release
pll_lock                          in     1                        asynchronous, PLL locked
soc_lbist_abort                   in     1                        asynchronous, abort request level
apb_psel                          in     1                        APB4
apb_penable                       in     1                        APB4
apb_pwrite                        in     1                        APB4
apb_paddr                         in     12                       APB4, byte address
apb_pwdata                        in     32                       APB4
apb_pstrb                         in     4                        APB4
apb_pprot                         in     3                        APB4, ignored
apb_pready                        out    1       0                high in the last cycle of a transfer
apb_prdata                        out    32      0                APB4
apb_pslverr                       out    1       0                APB4
lbist_chain_scan_in               out    1024    0                stimulus to chain scan-in
chain_lbist_scan_out              in     1024                     chain scan-out (cell 0)
lbist_part_clk                    out    17      running          partition clock, gated from clk_core
lbist_part_se                     out    17      0                partition scan enable
lbist_part_rst_n                  out    17      1                partition functional reset, active low
lbist_part_iso                    out    17      0                partition input isolation
lbist_part_macro_hold             out    17      0                macro outputs held at known values
lbist_part_macro_wblock           out    17      0                macro writes blocked
lbist_clu_pe_clk_force            out    16      0                cluster data-gating clocks forced on
lbist_acc_quiesce_req             out    1       0                quiesce request
acc_lbist_quiesce_ack             in     1                        quiesce acknowledge
acc_wrap_out                      in     OUT                      accelerator SoC-facing outputs
wrap_soc_out                      out    OUT     acc_wrap_out     wrapped outputs to the SoC
soc_wrap_in                       in     IN                       SoC inputs to the accelerator
wrap_acc_in                       out    IN      soc_wrap_in      wrapped inputs to the accelerator
lbist_soc_busy                    out    1       0                a session is in progress
lbist_soc_fence                   out    16      0                cluster fence mask (register FENCE)
lbist_soc_irq                     out    1       0                interrupt, level
lbist_soc_alarm                   out    6       0                one per error class, bit order as ERROR
lbist_mem_active                  out    17x32   0                MBIST-active level, bit [p][j] to the collar at position j of partition p
lbist_mem_cmd                     out    17x20   0                collar command per partition, ``mem_cmd_t``
mem_lbist_fail                    in     17x32                    collar fail bits per partition, bit j from position j
lbist_mem_chain                   out    17x4    0                repair-chain control per partition, ``mem_chain_t``
mem_lbist_chain                   in     17                       repair-chain output per partition
rst_axi_n                         in     1                        bus reset, asynchronous assert, synchronized release
lbist_axi_arvalid                 out    1       0                AXI4 read address valid
lbist_axi_araddr                  out    ADDR    0                byte address of the burst's first beat
lbist_axi_arlen                   out    8       0                beats of the burst minus 1, 0 to 15
lbist_axi_arsize                  out    3       3                always 3 (8 bytes a beat)
lbist_axi_arburst                 out    2       1                always 1 (INCR)
lbist_axi_arid                    out    4       0                always 0
lbist_axi_arcache                 out    4       0                ``IMAGE_CFG.ARCACHE``
lbist_axi_arprot                  out    3       0                ``IMAGE_CFG.ARPROT``
axi_lbist_arready                 in     1                        AXI4 read address ready
axi_lbist_rvalid                  in     1                        AXI4 read data valid
axi_lbist_rdata                   in     64                       one memory word of the image
axi_lbist_rresp                   in     2                        2 (SLVERR) and 3 (DECERR) are errors
axi_lbist_rlast                   in     1                        not used by the block
axi_lbist_rid                     in     4                        not used by the block
lbist_axi_rready                  out    1       0                high in every cycle outside the bus reset
================================  =====  ======  ===============  ==============================================

The AXI4 read master ports (``rst_axi_n`` to ``lbist_axi_rready``) are in the core clock
domain, but their outputs take the reset values above while the bus reset is asserted,
not the core reset (section "Resets").

The partition clocks leave through latch-based clock gates on ``clk_core``. A rising
edge of ``lbist_part_clk[p]`` always coincides with a rising edge of ``clk_core``. Every
partition-facing output resets to its functional value (clock running, scan enable
low, reset released, isolation and macro controls off, wrappers transparent, quiesce
request low).

wkl_lbist_hybrid
~~~~~~~~~~~~~~~~

The hybrid build has every port of the in-system build, the AXI4 read master included,
and these in addition.

====================  =====  ======  ===========  ===========================================
port                  dir    width   reset value  meaning
====================  =====  ======  ===========  ===========================================
tck                   in     1                    TAP clock, 50 MHz
trst_n                in     1                    TAP reset, asynchronous, active low
tms                   in     1                    TAP, sampled on rising tck
tdi                   in     1                    TAP, sampled on rising tck
tdo                   out    1       0            TAP, changes on falling tck
tdo_en                out    1       0            high in Shift-IR and Shift-DR
tester_lbist_chan     in     16                   tester input channels
lbist_tester_chan     out    16      0            tester output channels
lbist_tester_strobe   out    1       0            marks the core cycle that samples the inputs
====================  =====  ======  ===========  ===========================================

The hybrid top has the parameters of the in-system top (``AXI_ADDR_WIDTH`` included) and
``TAP_IDCODE``. Its
behaviour beyond the in-system build is specified in section "Hybrid build".

Resets
------

``rst_core_n`` resets the whole core domain. Its release is synchronized inside the
block by two flops, so the block leaves reset at the second rising edge of ``clk_core``
after ``rst_core_n`` rises, and the first core cycle after reset begins at the third.
An APB transfer whose setup phase falls in reset or in the cycle that ends at the third
edge is served by the register file in that first cycle, and ``apb_pready`` rises at the
fourth edge to complete it. A core reset in any session phase ends the session without
a result: no counter, error class or fence bit changes, and every partition-facing
output returns at once to its reset value (the accelerator is reset by the same
signal). Registers return to their reset values.

``rst_axi_n`` resets the read master's drain stage alone (section "AXI4 read master").
Its release is synchronized in the same way, so the drain stage leaves reset at the
second rising edge of ``clk_core`` after ``rst_axi_n`` rises, and its first cycle out of
reset begins at the third. ``lbist_axi_rready`` is high from that third edge, so a beat
offered in the first cycle is accepted on the edge that ends it. While the drain stage
is in reset, ``lbist_axi_arvalid`` and ``lbist_axi_rready`` are low, so the block
neither offers an address nor accepts a beat. A bus reset alone clears the count of
beats owed, which is right because the interconnect is reset with it and owes nothing
afterwards. It aborts a stored-pattern session that is running (section "Image errors")
and changes nothing else. A core reset alone leaves the drain stage as it is: an address
already offered stays offered until its handshake, and the beats still owed are accepted
and dropped, so ``IMAGE_STATUS.DRAIN`` can read 1 in the first cycle after a core reset.

The rest of the block sees the bus reset through a two-flop synchronizer, which samples
the drain stage's reset and not the pin. Let F be the first rising edge of ``clk_core``
after ``rst_axi_n`` falls. ``IMAGE_STATUS.BUS_RESET`` reads 1 from edge F + 1, or from
F + 2 when ``rst_axi_n`` falls too close to F for the synchronizer to take it on F. It
still reads 1 in the drain stage's first cycle out of reset and reads 0 from the fourth
edge after ``rst_axi_n`` rises. A pulse on ``rst_axi_n`` shorter than a cycle counts as a
bus reset too, because the drain stage stays in reset until the second edge after the
pin rises. For example, with ``rst_axi_n`` low from shortly after edge 99 to shortly
before edge 100, F is edge 100, the drain stage is in reset until edge 101,
``lbist_axi_rready`` is high from edge 102, and ``BUS_RESET`` reads 1 from edge 101 and 0
from edge 103.

No port accepts a transfer while the logic behind it is in reset. APB and the core's
side of the TAP crossing wait for the core reset, and the read channels wait for the
bus reset. The drain stage is the logic behind the read channels, and it is not reset
by ``rst_core_n``.

In the hybrid build, ``trst_n`` or the Test-Logic-Reset state resets the TAP alone. A
TAP reset never changes a core register or a running session. A core reset alone leaves
the TAP state machine and its data registers as they are. The crossing rules for these
cases are given in section "Hybrid build".

APB slave
---------

The slave is APB4 on a 4 KB window (``apb_paddr[11:0]``, word aligned, the two low bits
ignored). Every access takes exactly three cycles, because the slave adds one wait
state:

=====  ===========================  ==============================================
cycle  bus                          slave
=====  ===========================  ==============================================
1      setup phase                  registers the address, direction and data
2      access phase, wait cycle     ``apb_pready`` low, the register file serves
                                    the access
3      access phase, completes      ``apb_pready`` high, ``apb_prdata`` and
                                    ``apb_pslverr`` hold the answer
=====  ===========================  ==============================================

The wait cycle is the cycle in which the access is served. A write takes effect at the
clock edge that ends it, and a read returns the value that the register holds in it.
Every rule of this document that places an APB access in a cycle (a start, a lock, the
order against a TAP access) means its wait cycle. For example, a ``PATTERNS`` write with
its setup phase in cycle t is served in cycle t+1, the register holds the new value from
cycle t+2 on, and the transfer completes in cycle t+2. The next setup phase can follow in
cycle t+3, so APB accesses in a row are served three cycles apart.

``apb_pready``, ``apb_prdata`` and ``apb_pslverr`` come straight from flops.
``apb_prdata`` and ``apb_pslverr`` are 0 outside the completing cycle, and
``apb_pready`` is high only in it. While the core is in reset (including the two cycles
of synchronized release) ``apb_pready`` is low, so no transfer completes in reset. An
access phase that falls in reset waits and is served in the first cycle after it. The
slave relies on the APB4 rules that an access phase follows every setup phase and
lasts until ``apb_pready`` is high. ``apb_pslverr`` is high in the completing cycle of
an access that fails, and a failed write changes nothing. The slave signals an error
for:

* an unmapped address (read or write),
* a write to a read-only register,
* a write to a locked register while a session runs, or in the cycle that a session
  starts (section "Locking"),
* a ``CTRL`` write that asks for a start that is refused (section "Starting a session").

``apb_pstrb`` selects the bytes written. Bytes with a clear strobe keep their value, and
for write-1-to-clear and write-only registers their bits count as written with 0.
Reads of write-only registers return 0 without error. ``apb_pprot`` is ignored.

Register map
------------

Access types: RO read-only, RW read-write, W1C write 1 to clear, WO write-only (reads
return 0). The L column marks registers that are locked during a session.

=======  ====================  ======  ===  =============  ================================================
offset   name                  access  L    reset          fields
=======  ====================  ======  ===  =============  ================================================
0x000    ID                    RO           0x574B4C01     block identifier
0x004    BUILD                 RO           see fields     [0] hybrid build, [15:8] partitions (17), [31:16] chains (1024)
0x008    CTRL                  WO                          [0] START, [1] ABORT, [2] MBIST_START, [3] STORED_START
0x00C    STATUS                RO           0x0            see below
0x010    ERROR                 W1C          0x0            [0] SIGNATURE, [1] PARITY, [2] WATCHDOG, [3] ABORT, [4] MEMORY,
                                                           [5] IMAGE
0x014    IRQ_STATUS            W1C          0x0            [0] DONE
0x018    IRQ_ENABLE            RW           0x0            [3:0] error classes as ERROR, [4] DONE, [5] MEMORY, [6] IMAGE
0x01C    FENCE                 W1C          0x0            [15:0] fenced clusters
0x020    PATTERNS              RW      L    0x00000FFF     [15:0] number of patterns N minus 1
0x024    SHIFT_LENGTH          RW      L    0x000000FF     [7:0] shift length L minus 1
0x028    CLOCK_CFG             RW      L    0x00000208     [4:0] SETTLE, [8] SINGLE_PULSE, [9] PE_FORCE_CAPTURE, [13:12] LOW_TOGGLE
0x02C    RESEED_CFG            RW      L    0x0            [7:0] R, intervals between reseeds, 0 for never
0x030    COMPARE_ENABLE        RW      L    0x0000FFFF     [15:0] clusters in the compare and golden check
0x034    CAPTURE_ENABLE        RW      L    0x0001FFFF     [16:0] partitions that receive capture pulses
0x038    MACRO_BOUND           RW      L    0x0001FFFF     [16:0] partitions whose macro outputs are held in capture
0x03C    CHECK_CFG             RW      L    0x00000001     [0] GOLDEN_ENABLE
0x040    QUIESCE_TIMEOUT       RW      L    0x00001000     [19:0] core cycles to wait for the acknowledge
0x044    WATCHDOG_LIMIT        RW      L    0x00001000     [19:0] core cycles without progress, 0 disables
0x048    SCHED_PERIOD          RW           0x0            [31:0] scheduler period in core cycles, 0 disables
0x050    COUNTER_CLEAR         WO                          [0] RUN, [1] FAIL, [2] ABORT, [3] SKIP, [4] MBIST, [5] REPAIR,
                                                           [6] TRANSIENT
0x054    COUNT_RUN             RO           0x0            sessions started
0x058    COUNT_FAIL            RO           0x0            sessions ended with result fail
0x05C    COUNT_ABORT           RO           0x0            sessions ended with result aborted
0x060    COUNT_SKIP            RO           0x0            scheduler starts skipped
0x064    PROGRESS              RO           0x0            [15:0] pattern being loaded, [31:16] intervals voted
0x068    FAIL_STATUS           RO           0x0            [6:0] FIFO entries, [31:16] entries dropped (saturating)
0x06C    FAIL_ENTRY_LO         RO           0x0            head entry, see below
0x070    FAIL_ENTRY_HI         RO           0x0            head entry, a read pops
0x074    HIST_INDEX            RW           0x0            [6:0] history entry to read
0x078    HIST_DATA_LO          RO           0x0            majority cluster signature of entry HIST_INDEX
0x07C    HIST_DATA_HI          RO           0x0            shared signature of entry HIST_INDEX
0x080    HIST_STATUS           RO           0x0            [7:0] entries recorded (0 to 128), [8] UNRECORDED
0x084    HIST_NO_MAJORITY0..3  RO           0x0            4 registers, bit j of register i flags entry 32i + j
0x094    ERR_INJECT            WO                          [4:0] parity bit index, [31] FLIP
0x098    PARITY_STATUS         RO           0x0            [17:0] parity error per protected word
0x100    FIRST_FAIL0..15       RO           0x0            16 registers, [31] VALID, [23:8] pattern, [7:0] shift cycle
0x140    VOTE_FAIL0..15        RO           0x0            16 registers, [31] VALID, [9:0] first failing interval
0x180    SIGNATURE0..16        RO           0x0            17 registers, current MISR of partition p
0x200    SEED0..7              RW      L    0x0            8 seeds of two words, LO at 0x200 + 8s, HI at 0x204 + 8s
0x240    GOLDEN_CLUSTER        RW      L    0x0            golden cluster signature
0x244    GOLDEN_SHARED         RW      L    0x0            golden shared signature
0x300    STATIC_MASK_CLU0..1   RW      L    0x0            cluster-class chains 0 to 31, 32 to 59 ([27:0])
0x308    STATIC_MASK_SHR0..1   RW      L    0x0            shared chains 0 to 31, 32 to 63
0x340    WINDOW0..15           RW      L    0x0            16 mask window entries, see below
0x400    MBIST_FAIL_MAP0..16   RO           0x0            17 registers, bit j of register p: position j of partition p failed
0x444    MEM_FAIL_STATUS       RO           0x0            [6:0] FIFO entries, [31:16] entries dropped (saturating)
0x448    MEM_FAIL_ENTRY        RO           0x0            head entry, a read pops (section "Memory fail FIFO")
0x44C    MBIST_STATUS          RO           0x0            [2:0] RESULT, [3] PASS2
0x450    MBIST_CFG             RW      L    0x00000011     [0] REPAIR, [1] FRESH, [7:4] BACKGROUNDS
0x454    MBIST_SCHED           RW           0x0            [7:0] EVERY, scheduler session type
0x458    MBIST_DEPTH           RW      L    0x0FFF0FFF     [11:0] cluster-class depth minus 1, [27:16] shared depth minus 1
0x45C    MBIST_POS_CLU         RW      L    0xFFFFFFFF     [31:0] cluster-class positions tested
0x460    MBIST_POS_SHR         RW      L    0xFFFFFFFF     [31:0] shared-partition positions tested
0x464    MARCH_LENGTH          RW      L    0x00000006     [3:0] march elements M, 1 to 8
0x468    PAUSE_LENGTH          RW      L    0x0            [19:0] retention pause in core cycles
0x470    MARCH_ELEM0..7        RW      L    March C-       8 march elements (section "March table")
0x490    COUNT_MBIST           RO           0x0            MBIST sessions started
0x494    COUNT_REPAIR          RO           0x0            spare words newly committed
0x498    COUNT_TRANSIENT       RO           0x0            spare words released as transient
0x4A0    CHAIN_SELECT          RW           0x0            [4:0] partition of the repair-chain accesses
0x4A4    CHAIN_CTRL            WO                          [0] CAPTURE, [1] UPDATE
0x4A8    CHAIN_DATA            RW           0x0            a write shifts 32 bits, a read returns the bits shifted out
0x4C0    IMAGE_BASE_LO         RW      L    0x0            [31:3] image base address bits 31 to 3
0x4C4    IMAGE_BASE_HI         RW      L    0x0            [ADDR-33:0] image base address bits ADDR-1 to 32
0x4C8    IMAGE_SIZE            RW      L    0x0            [31:3] image window size in bytes, bits 31 to 3
0x4CC    IMAGE_CFG             RW      L    0x0            [3:0] ARCACHE, [6:4] ARPROT
0x4D0    IMAGE_STATUS          RO           0x0            [3:0] CAUSE, [8] DRAIN, [9] BUS_RESET, [10] HEADER_OK
0x4D4    IMAGE_BAD_ADDR_LO     RO           0x0            byte address of the first image error, bits 31 to 0
0x4D8    IMAGE_BAD_ADDR_HI     RO           0x0            [ADDR-33:0] byte address of the first image error, bits ADDR-1 to 32
0x4DC    SKIP_PERIODS          RO           0x0            skipped periods of the current or last stored-pattern session
0x4E0    STORED_SCHED          RW           0x0            [7:0] EVERY, scheduler session type
=======  ====================  ======  ===  =============  ================================================

The hybrid build adds ``COMP_CFG`` at 0x0A0 and ``CHAN_CLUSTER_ENABLE`` at 0x0A4
(section "Compressed configuration"). Every other offset is unmapped. ADDR is the
parameter ``AXI_ADDR_WIDTH``. At ``AXI_ADDR_WIDTH`` = 32, ``IMAGE_BASE_HI`` and
``IMAGE_BAD_ADDR_HI`` have no bits. The image registers are described in section "Image
registers". Bits not named in a field read as 0 and ignore writes.

STATUS
~~~~~~

=======  ================  ==============================================================
bits     field             meaning
=======  ================  ==============================================================
[0]      BUSY              a session is in progress (phase not IDLE)
[4:1]    PHASE             session phase, table below
[6:5]    RESULT            result of the last session: 0 none, 1 pass, 2 fail, 3 aborted
[8]      ABORT_PIN         synchronized ``soc_lbist_abort`` is high
[9]      PLL_UNLOCKED      synchronized ``pll_lock`` is low
[10]     PARITY_ERROR      a protected word has a parity error (PARITY_STATUS nonzero)
[11]     FIFO_OVERFLOW     a fail entry was dropped in the current or last session
[12]     NO_MAJORITY       a no-majority cycle or interval occurred in the current or last session
[13]     UNRECORDED        an interval of 128 or more occurred in the current or last session
[14]     START_ALLOWED     an LBIST start would be accepted now
[15]     MBIST             the current or last session is an MBIST session
[16]     CHAIN_BUSY        a repair-chain operation is running (section "Repair chain")
[17]     STORED            the current or last session is a stored-pattern session
[18]     STORED_ALLOWED    a stored-pattern start would be accepted now
=======  ================  ==============================================================

``pll_lock`` and ``soc_lbist_abort`` pass two-flop synchronizers that restart low with a
core reset, so ``PLL_UNLOCKED`` reads 1 in the first cycles after a core reset, until
``pll_lock`` has passed the synchronizer.

Bits 11 to 13 clear in the SEED phase of a session, together with ``PROGRESS``,
``HIST_STATUS``, the fail FIFO and the first-fail and vote registers, so a session
aborted before SEED leaves them as the previous session left them. RESULT keeps its value
until the next session ends. ``PROGRESS[15:0]`` reads p in pass p. In pass N and after the
session it reads N, and 0xFFFF when N is 65,536.

Session phases
~~~~~~~~~~~~~~

=====  ========  ===================================================================
code   phase     what happens
=====  ========  ===================================================================
0      IDLE      functional operation
1      QUIESCE   quiesce request high, waiting for the acknowledge
2      HOLD      wrappers hold, isolation and macro write block on
3      SWITCH    functional clocks stop, scan enable rises and settles
4      SEED      PRPG loaded with seed 0, MISRs and comparator cleared
5      SHIFT     a shift pass
6      CAPTURE   a capture window
7      CHECK     last interval vote and golden signature checks
8      RESTORE   scan enable falls, functional clocks resume, ordered functional reset
9      RELEASE   wrappers and isolation released, request dropped, waiting for the acknowledge to fall
10     SYNC      compressed session only, waiting for the tester's start word
11     MARCH     MBIST session, march passes and their drain
12     COLLECT   MBIST session, status queries to the collars
13     COMMIT    MBIST session, COMMIT or DISCARD sent, waiting for the MBIST-active level to fall
14     HEADER    stored-pattern session, header read and checked, before QUIESCE
15     FILL      stored-pattern session, after SEED, waiting for the prefetch buffer to fill
=====  ========  ===================================================================

Fail entry
~~~~~~~~~~

``FAIL_ENTRY_LO`` and ``FAIL_ENTRY_HI`` show the head of the 64-entry fail FIFO. Reading
``FAIL_ENTRY_HI`` pops the head when the FIFO is not empty. Software reads LO first and
then HI.

===============  =======  ==================================================================
register         bits     field
===============  =======  ==================================================================
FAIL_ENTRY_LO    [15:0]   MISMATCH, compactor bit positions in which the cluster differs
                          from the majority, or the positions that had a tie
FAIL_ENTRY_LO    [23:16]  SHIFT, shift cycle
FAIL_ENTRY_LO    [27:24]  CLUSTER
FAIL_ENTRY_LO    [28]     NO_MAJORITY, the entry reports a cycle without a majority
FAIL_ENTRY_LO    [31]     VALID, the FIFO was not empty
FAIL_ENTRY_HI    [15:0]   PATTERN, the pattern whose response was unloading
FAIL_ENTRY_HI    [31]     VALID, the FIFO was not empty (the read popped)
===============  =======  ==================================================================

A read of either register while the FIFO is empty returns 0. A pop in the same cycle as
a push by the comparator always takes effect, and so does the push, also when the FIFO
is full (the push takes the slot that the pop frees). When the FIFO is empty, the push
takes effect and the read returns 0 without a pop.

A ``FAIL_ENTRY_LO`` read also keeps a copy of the head entry for the ``FAIL_ENTRY_HI``
read that follows, so that the two halves always belong to one entry. When SEED clears
the FIFO between the two reads (also in the cycle of the LO read), the HI read returns
the PATTERN of the entry that LO showed with VALID clear and pops nothing. The full rule,
which also covers a second master, is in section "Register access from the TAP".

Mask window entry
~~~~~~~~~~~~~~~~~

=======  ========  =========================================================
bits     field     meaning
=======  ========  =========================================================
[0]      VALID     the entry masks
[1]      CLASS     0 cluster class, 1 shared partition
[7:2]    CHAIN     chain within the class (a cluster-class chain above 59 masks nothing)
[15:8]   FIRST     first shift cycle masked
[23:16]  LAST      last shift cycle masked (an entry with LAST below FIRST masks nothing)
=======  ========  =========================================================

Configuration fields
~~~~~~~~~~~~~~~~~~~~

``CLOCK_CFG.SETTLE`` is the scan-enable settle time S in core cycles. A written value is
stored saturated to the range 1 to 20 and reads back as stored. ``SINGLE_PULSE`` selects
a single capture pulse instead of the launch-capture pair. ``PE_FORCE_CAPTURE`` keeps the
cluster PE clocks forced on in capture windows too. ``LOW_TOGGLE`` selects the toggle
rate of the low-toggle mode: 0 off, 1 one half, 2 one quarter, 3 one eighth.

``PATTERNS`` holds N - 1 (N from 1 to 65,536) and ``SHIFT_LENGTH`` holds L - 1 (L from 1
to 256).

Protected words and parity
~~~~~~~~~~~~~~~~~~~~~~~~~~

The 16 seed words and the two golden signatures are protected by one even-parity bit
each, computed whenever the word is written. Protected word i is ``SEED(i/2)`` LO for
even i and HI for odd i (i = 0 to 15), 16 is ``GOLDEN_CLUSTER`` and 17 is
``GOLDEN_SHARED``. ``PARITY_STATUS[i]`` is high while word i and its parity bit disagree.
Any bit of ``PARITY_STATUS`` is a standing parity error (``STATUS.PARITY_ERROR``).

A write to ``ERR_INJECT`` with ``FLIP`` set inverts the stored parity bit of word INDEX
(0 to 17, a larger index does nothing). It is accepted at any time, also during a
session, so that the parity error mechanism can be tested. Rewriting the word recomputes
its parity and clears the error.

A parity error that appears sets ``ERROR.PARITY`` in every phase, IDLE included, so a
seed that goes bad between sessions raises the alarm and not only ``COUNT_SKIP``
(section "Errors, interrupt and alarms"). A standing error also refuses every start and
aborts a session (section "Abort").

A word or parity bit that changes without a write, such as an upset of its storage,
refuses starts from the cycle after ``PARITY_STATUS`` shows it. A start accepted in that
one cycle is aborted in the next with ``ERROR.PARITY``.

Locking
~~~~~~~

Registers marked L are locked from the cycle a session starts until the session is back
in IDLE, for every session type. A write to a locked register during that time fails
with ``apb_pslverr`` and has no effect. A write that lands in the same cycle as a
scheduler start is locked in the same way, so the session always uses the values that
were there before it started. A scheduler attempt that is refused starts nothing and
locks nothing.

Session
-------

Starting a session
~~~~~~~~~~~~~~~~~~

A session is started by writing ``CTRL.START``, by the scheduler, or in the hybrid build
by a TAP register write. A start is accepted only when all of these hold, and
``STATUS.START_ALLOWED`` shows their conjunction:

* the phase is IDLE,
* the synchronized abort pin is low and the synchronized ``pll_lock`` is high,
* there is no standing parity error (for an upset of a stored word, see section
  "Protected words and parity"),
* ``acc_lbist_quiesce_ack`` was low in the cycle before,
* ``CHECK_CFG.GOLDEN_ENABLE`` is set or at least three clusters are set in
  ``COMPARE_ENABLE`` (LBIST and stored-pattern sessions),
* no repair-chain operation is running (``STATUS.CHAIN_BUSY`` low).

A start is decided on the register values at its own cycle, so a start in the cycle
right after a write to ``COMPARE_ENABLE``, ``CHECK_CFG``, ``COMP_CFG``, ``IMAGE_SIZE``, a
protected word or ``ERR_INJECT`` already sees the values and the parity that the write
leaves.

The acknowledge condition only matters when the accelerator holds its acknowledge high
outside the handshake, for example after a release timeout (section "Phases"). A
scheduler attempt refused for it counts as skipped.

A ``CTRL`` write with ``START`` set that is not accepted fails with ``apb_pslverr``. This
includes a write with both ``START`` and ``ABORT`` set, because an abort wins over a start
in the same cycle. A start accepted in cycle t shows ``BUSY`` from cycle t+1 on and
increments ``COUNT_RUN``. When a TAP or APB start and a scheduler start meet in one cycle,
the session starts once and the scheduler's attempt counts as skipped. A ``CTRL.ABORT``
served in the cycle of a scheduler attempt refuses it, and the attempt counts in
``COUNT_SKIP``.

``CTRL.MBIST_START`` starts an MBIST session under the same rules (section "Memory
BIST"), and ``CTRL.STORED_START`` starts a stored-pattern session under the rules of
section "Starting a stored-pattern session". A write with more than one of ``START``,
``MBIST_START`` and ``STORED_START`` set fails and starts nothing. ``CTRL.ABORT`` while
idle does nothing. A start bit while busy (including during RESTORE and RELEASE) fails
and changes nothing, except that the ``ABORT`` bit of the same write still aborts the
running session, and so does the ``ABORT`` bit of a write that sets more than one start
bit.

Phases
~~~~~~

A session walks through QUIESCE, HOLD, SWITCH and SEED once. It then runs N + 1 shift
passes (SHIFT) with a capture window (CAPTURE) between consecutive passes, then CHECK,
RESTORE and RELEASE, and returns to IDLE. A stored-pattern session adds HEADER before
QUIESCE and FILL after SEED (section "Phases of a stored-pattern session").

QUIESCE raises ``lbist_acc_quiesce_req`` on edge Q and waits for
``acc_lbist_quiesce_ack``. Q is the edge after the one on which ``BUSY`` rises, whether
the start came from APB, the TAP or the scheduler, and in a stored-pattern session the
edge after the one that accepts the header. The acknowledge must be sampled high by
edge Q + T - 2, where T is ``QUIESCE_TIMEOUT``, so a value below 3 times out every
session in QUIESCE. The timeout is taken on edge Q + T - 1, where HOLD would have begun,
so RELEASE begins there and the request falls on Q + T (on Q, with the request falling
on Q + 1, when T is 0). Nothing else has been switched.
The session has result aborted, sets ``ERROR.WATCHDOG`` and ``ERROR.ABORT`` and
increments ``COUNT_ABORT``, as after a release timeout. HOLD engages the wrappers, sets ``lbist_part_iso`` and
``lbist_part_macro_wblock`` on every partition. SWITCH stops the functional clocks and
raises scan enable. SEED loads seed 0 into the PRPG and clears the MISRs, the
comparator's first-fail registers, vote results, the fail FIFO, the drop counter and the
history.

HOLD begins on edge H, one edge after the first edge on which the block samples the
acknowledge high while the request is high. The wrappers hold, and ``lbist_part_iso``
and ``lbist_part_macro_wblock`` rise, on edge H + 1. They hold the value that
``acc_wrap_out`` has in the cycle that ends on edge H + 1. The next phase (SWITCH, or
MARCH in an MBIST session) begins on edge H + 3. HOLD therefore lasts three cycles in
both session types. For example, an acknowledge that rises on edge 84 is sampled on
edge 85, HOLD begins on 86, the wrappers hold from 87 and SWITCH begins on 89.

Pass p (p = 0 to N) unloads the response of pattern p - 1 and loads pattern p. Pass 0
unloads the functional state, which is not compacted into the MISRs or compared. Pass N
loads stimulus that is never captured.

RESTORE brings every partition back to functional operation:

1. scan enable falls (if it is high) and settles for S cycles with no clock pulse,
2. every ``lbist_part_rst_n`` is asserted, and then the functional clocks run again,
3. the shared partition's reset is released, and then each cluster's in turn,
4. the PE clock force, macro hold and macro write block are already off by then.

When the resets are asserted on edge E, the functional pulses come from edge E + 2 on.
The shared partition's reset is released on edge E + 10, after the pulses of edges E + 2
to E + 9, and cluster c's on edge E + 10 + 4 (c + 1). E is never the edge on which scan
enable falls, also at S = 1.

RELEASE releases the wrappers, clears ``lbist_part_iso`` and drops the quiesce request,
then waits until the acknowledge is low. The result is then posted, ``BUSY`` falls, and
``IRQ_STATUS.DONE`` is set. Let RELEASE begin on edge B. The wrappers and
``lbist_part_iso`` are released on edge B + 1, and the request falls on edge R = B + 2.
(An MBIST session drops all of them on edge B, section "Phases of an MBIST session".)
A session that enters RELEASE from QUIESCE, after an abort or the quiesce timeout, has
engaged no wrapper, and its request falls on R = B + 1.
Let F_a be the edge on which the acknowledge falls, or R when it is already low. The
block first samples it low on edge L = max(R, F_a) + 1, and the session ends on edge
L + 1 (section "Session end"). So ``BUSY`` falls exactly two edges after the
acknowledge when the acknowledge falls on R or later, and on R + 2 when it was already
low. For example, with RELEASE beginning on edge 100 and an acknowledge that falls on
edge 104, the wrappers are released on 101, the request falls on 102, the acknowledge
is sampled low on 105 and ``BUSY`` falls on 106.

The wait in RELEASE is bounded too, by T_R = max(``QUIESCE_TIMEOUT``, 16) cycles. Let
the request fall on edge R. If the acknowledge is still high in each of the T_R + 1
cycles after R, that is, it has not fallen by edge R + T_R, the session leaves RELEASE
at edge R + T_R + 2, also when the acknowledge falls on edge R + T_R + 1, and ends
there (``BUSY`` falls and ``IRQ_STATUS.DONE`` is set as after any RELEASE). Such a
session has result aborted and sets ``ERROR.WATCHDOG`` and ``ERROR.ABORT``, and it
increments ``COUNT_ABORT`` and not ``COUNT_FAIL``, also when a cluster had failed.
Cluster failures seen before are fenced, as in an aborted session. A session that was
already aborted keeps its classes and adds ``ERROR.WATCHDOG``. Starts stay refused
while the acknowledge is high (section "Starting a session").

The floor of 16 is the accelerator's own limit for dropping the acknowledge (section
"Integration rules"), so an accelerator that keeps that rule never reaches the release
timeout, whatever ``QUIESCE_TIMEOUT`` holds. For example, with ``QUIESCE_TIMEOUT`` at 4
an acknowledge that falls on edge R + 16 ends the session normally, and one that falls
on edge R + 17 ends it on edge R + 18 through the timeout. Only the wait in QUIESCE
uses the register value as it is.

Shift period
~~~~~~~~~~~~

During SHIFT every partition with a scan enable high receives one clock pulse every four
core cycles. Let a shift pulse fall on core edge P. The block changes
``lbist_chain_scan_in`` only on edge P - 2 of each period, so scan-in is stable from two
cycles before to two cycles after every shift pulse. The block samples
``chain_lbist_scan_out`` at edge P - 1, which is after the previous pulse and before this
one. Shift cycle k (k = 0 to L - 1) of a pass therefore observes cell k of every chain
of length greater than k, and the stimulus bit that the block drives in shift cycle k
ends in cell k - (L - Lc) of a chain of length Lc, when that index is not negative.

For a chain shorter than L, shift cycle k with k of at least Lc observes the stimulus bit
that was driven in shift cycle k - Lc of the same pass. These bits are known, so they need
no mask.

Capture window
~~~~~~~~~~~~~~

Let the last shift pulse of a pass fall on edge P, and S be the settle value.

=================  ==========================================================
edge               event at the ports
=================  ==========================================================
P + 1              ``lbist_part_se`` falls on every partition
P + 1 + S          launch pulse on every partition set in ``CAPTURE_ENABLE``
P + 2 + S          capture pulse on the same partitions (not in single-pulse mode)
P + 3 + S          ``lbist_part_se`` rises (P + 2 + S in single-pulse mode)
P + 3 + 2S         first shift pulse of the next pass (P + 2 + 2S in single-pulse mode)
=================  ==========================================================

``lbist_part_macro_hold[p]`` is high from P + 1 to the edge on which scan enable rises,
for partitions set in ``MACRO_BOUND``. ``lbist_clu_pe_clk_force`` is high while scan
enable is high, and during capture windows too when ``PE_FORCE_CAPTURE`` is set. A
partition clear in ``CAPTURE_ENABLE`` receives no pulse in the window, so its chains
unload the stimulus that was loaded.

The window adds 2S - 1 core cycles to the four of an ordinary shift period. The launch
and capture pulses are an atomic pair: once the launch pulse is committed, the capture
pulse follows, and an abort takes effect after it.

No clock pulse reaches a partition while its scan enable is high and has been high for
fewer than S cycles, or is low and has been low for fewer than S cycles, except that
the first S cycles after reset are functional.

Stimulus
~~~~~~~~

The PRPG is a 64-bit ring generator with state x and transition x' = A x, where row i of
A is ``PRPG_NEXT_MASK[i]``. The phase shifter forms cluster-class output k as the parity
of x AND ``PS_CLUSTER_MASK[k]`` and shared output k as the parity of x AND
``PS_SHARED_MASK[k]``.

In SEED, x is loaded with seed 0 (``SEED0`` HI in bits 63 to 32, LO in 31 to 0), the
reseed count j is set to 0, and every low-toggle hold bit is cleared to 0. Then for
every pass p and every shift cycle k in order:

1. Before shift cycle 0 of pass p, with 0 < p < N, R > 0 and p a multiple of 64R, j is
   incremented and x is loaded with seed j mod 8. This happens in the capture window
   that precedes pass p and costs no cycles.
2. The toggle enable is 1 when ``LOW_TOGGLE`` is 0. Otherwise it is x[63] for a rate of
   one half, x[63] AND x[62] for one quarter, and x[63] AND x[62] AND x[61] for one
   eighth.
3. When the toggle enable is 1, every hold bit takes the phase shifter output. The
   stimulus of shift cycle k is the hold bits: cluster-class bit k' goes to chain
   60c + k' of every cluster c and shared bit k' to chain 960 + k'.
4. x advances once: x = A x.

Response path
~~~~~~~~~~~~~

For every pass p of 1 or more and every shift cycle k, each partition takes its observed
scan-out bits, clears the bits of masked chains, and compacts them into a 16-bit word.
Bit j of the word is the parity of the unmasked scan-out bits of the chains whose
compactor column has bit j set (``COMPACTOR_CLUSTER_COLUMN`` for cluster chains,
``COMPACTOR_SHARED_COLUMN`` for shared chains). Each partition's MISR, cleared to 0 in
SEED, then takes the word d:

  m' = {m[30:0], 0} XOR (m[31] ? MISR_POLY : 0) XOR {16'h0, d}

A chain is masked in shift cycle k when its static mask bit is set, or when a valid
window entry of its class names it and FIRST <= k <= LAST. The same masks apply in every
pass. A cycle with every chain masked is legal and gives a word of 0, which still steps
the MISR.

``SIGNATURE[p]`` reads partition p's MISR at any time.

Cross-cluster compare
~~~~~~~~~~~~~~~~~~~~~

For every pass p of 1 or more and every shift cycle k, the comparator takes the 16
cluster words. Let E be the set of clusters in ``COMPARE_ENABLE``. For every bit position
j it counts the clusters in E with bit j set. If E has fewer than three clusters, or
any position has a tie (count equal to half of E), the cycle has no majority: one entry
with ``NO_MAJORITY`` set, ``CLUSTER`` 0 and ``MISMATCH`` holding the tied positions (all
ones when E has fewer than three clusters) is pushed, and nothing is attributed.
Otherwise each position's majority value is the value held by more than half of E, and
every cluster in E that differs from the majority in any position fails the cycle.

Every failing cluster gets one entry (cluster, mismatch vector, shift cycle k, pattern
p - 1). Entries are pushed at up to one per core cycle in ascending cluster order, so at
most four entries per shift cycle. Entries that do not fit in those four slots, or that
meet a full FIFO, are dropped and counted in ``FAIL_STATUS``. A failing cluster whose
``FIRST_FAIL`` register is not yet valid records pattern p - 1 and shift cycle k there,
whether or not its entry was pushed.

Intervals and history
~~~~~~~~~~~~~~~~~~~~~

Interval i contains patterns 64i to 64i + 63. An interval ends when the last shift cycle
of its last pattern has entered the MISRs, or of pattern N - 1 when that comes first.
At that moment the 17 MISR values are taken as the interval's snapshot, and the MISRs
keep running.

The comparator then votes the 16 cluster snapshots. Over the clusters in E, a signature
held by more than half of them is the majority. A cluster in E whose snapshot differs
from the majority fails the interval and, if its ``VOTE_FAIL`` register is not yet valid,
records i there. With fewer than three clusters in E, or no signature held by more than
half, the interval has no majority and nothing is attributed.

Interval i below 128 is written to history entry i as the majority cluster signature
(0 when there is no majority) and the shared snapshot, and bit i of
``HIST_NO_MAJORITY`` is set when there was no majority. ``HIST_STATUS`` counts the
entries written. An interval of 128 or more is not recorded and sets
``HIST_STATUS.UNRECORDED``. A write to ``HIST_INDEX`` reads the entry into
``HIST_DATA_LO`` and ``HIST_DATA_HI``, which hold it from the second cycle after the
write, so any later access sees it.

Result
~~~~~~

In CHECK, after the last interval's vote, and when ``GOLDEN_ENABLE`` is set, the final
signature of every cluster in E is compared with ``GOLDEN_CLUSTER`` and the shared
signature with ``GOLDEN_SHARED``. A cluster fails the session when it failed a cycle
compare, an interval vote or the golden check. The session result is fail when a cluster
failed or the shared signature differs from its golden value, and pass otherwise. A
failed session sets ``ERROR.SIGNATURE`` and increments ``COUNT_FAIL``. Every cluster
that failed is set in ``FENCE``, also when the session is aborted after the failure was
seen. ``FENCE`` drives ``lbist_soc_fence`` and is cleared only by software.

CHECK waits until the last interval has been voted and written to the history. Let G be
the edge on which the block first sees that done, and in a stored-pattern session also
the trailer checked (section "Trailer and result"). With the golden check, which takes
one partition a cycle, clusters first and the shared partition last, RESTORE begins on
edge G + 19. Without it (``GOLDEN_ENABLE`` clear, or a trailer CRC mismatch) RESTORE
begins on G + 1.

Let P be the edge of the last shift pulse of pass N. CHECK begins on edge P + S, and the
watchdog count restarts there for the last time before RESTORE, so a ``WATCHDOG_LIMIT``
below the number of edges from P + S to the start of RESTORE aborts the session in
CHECK. The last interval's vote starts once its snapshot has left the MISRs and the vote
of the interval before it has finished, so in an LBIST session

  G = V = max(P + 39, P' + 74)

where P' is the edge of the last shift pulse of pass 64 floor((N - 1) / 64), which ends
the interval before the last. With N of 64 or less there is no such interval and
G = P + 39. The second term only wins when the passes after P' take fewer than 35 cycles
in all. An LBIST pass takes 4L + 2S - 1 cycles (4L + 2S - 2 with a single pulse), so for
example N = 65 at L = 1 and S = 1 with a single pulse has P' = P - 4 and G = P + 70.
Nothing else moves G. The number of failing clusters and the fail pushes, the compare
enables and the reseeding leave it alone.

Scan enable is already low in CHECK, so no port changes on the edge on which RESTORE
begins. The resets are asserted three edges later (edge E of section "Phases"), on
G + 22 with the golden check and on G + 4 without it. For example, a session of 10
patterns at L = 4 asserts its resets on P + 61 with the golden check and on P + 43
without it.

In a stored-pattern session the trailer check can come later. Let h be the edge that
takes trailer word T + 1 on the read data channel, and K = R + 1 - floor((2E + 1) / 4)
the number of image words after the one that holds record N's check word (R, E and T as
in section "Image format"). These words leave the prefetch buffer in order, at most two
in every three cycles, so

  max(V, h + 7) <= G <= max(V, h + 7 + floor((K - 1) / 2))

G takes the lower value when trailer word T + 1 arrives ceil(K / 2) or more edges after
trailer word T, and the upper one when all K words arrive on consecutive edges. For
example, a trailer word T + 1 that arrives alone on P + 60 gives G = P + 67, and the
resets follow on P + 71 without the golden check. A trailer that never arrives holds the
session in CHECK until the watchdog or another abort ends it.

Session end
~~~~~~~~~~~

A session of either type ends on edge D, which is L + 1 after an ordinary RELEASE
(section "Phases") or R + T_R + 2 after a release timeout. The outcome is posted on two
consecutive edges:

===========  =================================================================
edge         what changes
===========  =================================================================
D            ``STATUS.PHASE`` shows IDLE, ``STATUS.BUSY`` and ``lbist_soc_busy``
             fall, ``STATUS.RESULT`` and (MBIST sessions) ``MBIST_STATUS.RESULT``
             show the new result, and ``STATUS.START_ALLOWED`` can rise
D + 1        the ``ERROR`` classes (``MEMORY`` included) and ``lbist_soc_alarm``,
             ``FENCE`` and ``lbist_soc_fence``, ``IRQ_STATUS.DONE``,
             ``lbist_soc_irq``, ``COUNT_FAIL`` and ``COUNT_ABORT``
===========  =================================================================

``COUNT_RUN`` and ``COUNT_MBIST`` count at the start, and ``COUNT_REPAIR`` and
``COUNT_TRANSIENT`` on the edge that begins RELEASE (section "Session outcome"). An APB
read served in the cycle that ends on D + 1 sees ``BUSY`` low and the registers of the
second row still as the previous session left them. Because APB accesses are served at
least three cycles apart (section "APB slave"), a read issued straight after the read
that saw ``BUSY`` low returns the whole outcome. The same holds through the TAP's
REG_ACCESS register, whose accesses are served further apart still, and for a mix of
the two masters. The TAP's STATUS register takes ``BUSY``, ``PHASE`` and ``RESULT`` one
edge later than the ``ERROR`` and ``MEMORY`` bits, so a STATUS capture that shows
``BUSY`` low also shows the whole set of error classes.

Abort
-----

An abort is requested by ``CTRL.ABORT``, by the abort pin, by ``pll_lock`` falling, by the
watchdog, or by a standing parity error, and in a stored-pattern session by an image
error (section "Image errors"). The pin, a low ``pll_lock`` and a standing parity error
are levels: while one is present a start is refused and a session in any phase aborts.
The watchdog counts core cycles since the last phase change or completed shift pass and
aborts when the count reaches a nonzero ``WATCHDOG_LIMIT``. It does not act in QUIESCE,
whose wait is bounded by ``QUIESCE_TIMEOUT`` alone, nor in RESTORE and RELEASE. RESTORE
has a fixed length, and RELEASE is bounded by the release timeout of section "Phases".
In a stored-pattern session the watchdog also acts in HEADER and FILL, and it restarts
on every period that is taken (section "Phases of a stored-pattern session").

The count restarts at 0 on every edge on which the phase changes, and on edge P - 3 of
the last shift pulse P of every pass (section "Capture window"). In an MBIST session it
also restarts on every edge of MARCH and COLLECT (section "Session outcome"). On every
other edge it grows by one, so the cycle that begins at a restart is not counted. Let
the last restart be on edge P_w and the limit be W. The count reaches W on edge
P_w + W, which is the watchdog's abort edge A (the abort bound below counts from it),
and the sequencer takes the abort one edge later, on A + 1. A phase is therefore
aborted exactly when no restart comes on any of the edges P_w + 1 to P_w + W. For
example, HOLD runs from edge H to H + 3 (section "Phases"). With W = 1 the abort edge is
H + 1 and RELEASE begins on H + 2, with W = 2 they are H + 2 and H + 3, and with
W = 3 the count restarts on H + 3, where the next phase begins, and the session goes
on. So a limit of 1 or 2 aborts every session in HOLD.

An abort is accepted in every phase from QUIESCE to CHECK, and in a stored-pattern
session in HEADER and FILL too (section "Abort of a stored-pattern session"). In QUIESCE
and HOLD the steps are undone in reverse order: the wrappers are released and the
request is withdrawn at once, and the session waits in RELEASE until the acknowledge is
low. From SWITCH on, the session goes through RESTORE.

The sequencer takes an abort on edge A_s, which is the abort edge A of the bound below
for a ``CTRL.ABORT`` write from APB or the TAP, A + 2 for the abort pin and
``pll_lock``, which pass a two-flop synchronizer, and A + 1 for the watchdog and a
parity error. In a stored-pattern session it takes an error response on A + 2, where A
is the edge that accepts the beat, and a bad record on A + 2, where A is the edge on
which the record is found bad (section "Record check"). For a bus reset, A is the first
rising edge of ``clk_core`` after ``rst_axi_n`` falls (edge F of section "Resets"), and
A_s is A + 3, or A + 4 when ``rst_axi_n`` falls too close to A for the synchronizer to
take it on A. The next phase begins on A_s. After an abort in QUIESCE, RELEASE begins on
A_s and the request is low from edge A_s + 1. The wrappers were never engaged. After an
abort in HOLD, RELEASE begins on A_s, the wrappers, ``lbist_part_iso`` and
``lbist_part_macro_wblock`` (in an MBIST session also ``lbist_clu_pe_clk_force``) are
released on edge A_s + 1, and the request falls on A_s + 2. In both cases the session
then ends as after any RELEASE (section "Phases"), on edge L + 1, with R the edge on
which the request fell. An abort taken on edge H, where HOLD would begin, is one in
QUIESCE, and one taken on edge H + 3, where the next phase would begin, is one in HOLD.
Likewise, an abort taken on the edge on which RESTORE would begin after CHECK (section
"Result") is one in CHECK, and the session has result aborted.
For example, a ``CTRL.ABORT`` write served in the cycle that ends on edge H + 3, with
the acknowledge falling on edge H + 12, releases the wrappers on H + 4 and the request
on H + 5, and the session ends on edge H + 14. In a capture window whose launch pulse has
been committed, the capture pulse follows first. After an abort in SHIFT or CAPTURE the
pulses of the schedule up to edge A_s + 3 still fall (a launch pulse among them is
followed by its capture pulse), the shift cycles they unload are masked, compacted,
compared and put on the output channels like any other, the failures they show are
fenced, and no other shift, launch or capture pulse follows. An abort in RESTORE or
RELEASE changes nothing.

An aborted session has result aborted, sets ``ERROR.ABORT``, and increments
``COUNT_ABORT``. A watchdog abort also sets ``ERROR.WATCHDOG``, a parity abort
``ERROR.PARITY`` and an image error ``ERROR.IMAGE``. Cluster failures seen before the
abort are fenced.

The block reaches the functional-safe state within 192 core cycles after the abort:
every partition clock running functionally, scan enable low, isolation, macro and PE
force controls off, every partition reset released, wrappers transparent, and quiesce
request and acknowledge low. The count starts at the core edge that ends the wait cycle
of an APB ``CTRL.ABORT`` write (one edge before the transfer completes), at the first core edge that sees the abort pin high or
``pll_lock`` low, at the edge on which the watchdog count reaches its limit, or at the
edge that ends the wait cycle of the ``ERR_INJECT`` write or the cycle in which the parity error appears.
The bound assumes the accelerator's 16-cycle acknowledge rule. Its worst case is an
abort in SHIFT at the maximum settle: 3 cycles to reach the ports, 20 settle, 8 reset
hold, 68 cycles of staggered release, a few cycles for the wrappers and request, 16 for
the acknowledge, and the synchronizer's 2 cycles. An accelerator that breaks the rule
and keeps its acknowledge high gets every other output of the functional-safe state
within the bound, and the session ends through the release timeout.

Errors, interrupt and alarms
----------------------------

``ERROR`` bits are sticky and cleared by writing 1. When a bit is set and cleared by a
write in the same cycle, it stays set. ``lbist_soc_alarm[i]`` equals ``ERROR[i]``.
``IRQ_STATUS.DONE`` is set when a session ends in any result.

The classes are set by the result of a session (sections "Result", "Abort" and "Image
errors") and, for ``ERROR.PARITY``, also whenever a bit of ``PARITY_STATUS`` rises.
``ERROR.PARITY`` is set on the core edge that ends the first cycle in which
``PARITY_STATUS`` shows a bit that was clear in the cycle before, in any phase. For an
``ERR_INJECT`` write whose wait cycle ends at edge E, ``PARITY_STATUS`` shows the bit
from E on, and ``lbist_soc_alarm[1]`` rises at E + 1, the edge that completes the write.
An error that stands after software has cleared ``ERROR.PARITY`` does not set it again.
It is set again when another bit of ``PARITY_STATUS`` rises, or when the error goes away
(``PARITY_STATUS`` bit clear) and comes back. A session aborted by a parity error also
reports ``ERROR.PARITY`` with its result, as any aborted session reports its classes.
``lbist_soc_irq`` is high while any bit of ``ERROR`` or ``IRQ_STATUS`` is set whose
``IRQ_ENABLE`` bit is set, where ``ERROR.MEMORY`` is enabled by ``IRQ_ENABLE.MEMORY``
and ``ERROR.IMAGE`` by ``IRQ_ENABLE.IMAGE``. Fail-FIFO overflow, no majority and an
unrecorded interval are status, not errors.

Scheduler
---------

While ``SCHED_PERIOD`` is nonzero the scheduler counts core cycles and attempts a start
every ``SCHED_PERIOD`` cycles. A write to ``SCHED_PERIOD`` restarts the count, so the
first attempt comes ``SCHED_PERIOD`` cycles after the write. An attempt that is not
accepted (section "Starting a session") increments ``COUNT_SKIP``.

The type of the session an attempt starts is set by ``MBIST_SCHED.EVERY`` (E_m) and
``STORED_SCHED.EVERY`` (E_s). Every attempt belongs to a slot k (k = 1, 2, ... since the
last write to ``MBIST_SCHED`` or ``STORED_SCHED`` or the last core reset). Slot k is an
MBIST slot when E_m is not 0 and k is a multiple of E_m. A stored-pattern session
becomes *due* at slot k when E_s is not 0 and k is a multiple of E_s, and it stays due
until a slot has been used for it. A slot that is not an MBIST slot is a stored-pattern
slot while a stored-pattern session is due, and an LBIST slot otherwise. So when an
MBIST and a stored-pattern session are due at the same slot, the MBIST session runs
first and the stored-pattern session takes the next slot that is not an MBIST slot, in
place of an LBIST session. Two stored-pattern sessions that are due at once run once.

An accepted start uses its slot, and the next attempt belongs to slot k + 1. An attempt
refused by a rule that also holds for an LBIST session (for example a standing parity
error, or a session already running) does not use its slot, so the next attempt tries
the same type again. An attempt at a stored-pattern slot that is refused only by a rule
of stored-pattern sessions (section "Starting a stored-pattern session") uses its slot,
and the stored-pattern session is no longer due. So a memory that never answers holds
back stored-pattern sessions alone. Both kinds of refused attempt increment
``COUNT_SKIP``.

For example, with E_m = 2 and E_s = 4 the slots run LBIST, MBIST, LBIST, MBIST,
stored-pattern, MBIST, LBIST, MBIST, stored-pattern, MBIST and so on. E_m = 1 runs MBIST
sessions alone and never a stored-pattern session, and E_s = 1 with E_m = 0 runs
stored-pattern sessions alone. A write to either register or a core reset also clears a
due stored-pattern session.

Counters
--------

``COUNT_RUN``, ``COUNT_FAIL``, ``COUNT_ABORT``, ``COUNT_SKIP``, ``COUNT_MBIST``,
``COUNT_REPAIR`` and ``COUNT_TRANSIENT`` are 32 bits and wrap. ``COUNT_RUN`` counts
sessions of every type.
``COUNTER_CLEAR`` sets the counters whose bit is written 1 to 0. A clear in the same
cycle as an increment clears. A stored-pattern session counts in ``COUNT_RUN`` and, by
its result, in ``COUNT_FAIL`` or ``COUNT_ABORT`` (section "Image errors").
``SKIP_PERIODS`` is not one of these counters. It saturates, and a stored-pattern start
clears it.

Hybrid build
------------

The hybrid build adds an IEEE 1149.1 TAP, 16 tester input channels and 16 tester output
channels to the in-system build. The TAP is a second master of the register file. The
channels let a tester apply compressed deterministic patterns through the same chains,
ring generator and phase shifter that LBIST uses. A session is an LBIST session or a
compressed session according to ``COMP_CFG.COMPRESSED``, and switching between the two
needs nothing but that configuration. Everything in the sections above applies to the
hybrid build unless this section says otherwise.

Compressed configuration
~~~~~~~~~~~~~~~~~~~~~~~~

These registers exist in the hybrid build only. In the in-system build their offsets
are unmapped.

=======  ====================  ======  ===  ==========  =====================================================
offset   name                  access  L    reset       fields
=======  ====================  ======  ===  ==========  =====================================================
0x0A0    COMP_CFG              RW      L    0x00000400  [0] COMPRESSED, [1] ISO_OFF, [4:2] MASK_ENTRIES,
                                                        [11:8] INIT_CYCLES
0x0A4    CHAN_CLUSTER_ENABLE   RW      L    0x0000FFFF  [15:0] clusters whose compactor words reach the
                                                        output channels
=======  ====================  ======  ===  ==========  =====================================================

``COMPRESSED`` selects a compressed session. ``ISO_OFF`` keeps ``lbist_part_iso`` low on
every partition for the whole of a compressed session, so that the wires into the
clusters are tested through their real paths. It has no effect on an LBIST session.
``MASK_ENTRIES`` (E) is the number of mask-stream entries per pattern, stored saturated
to 4. ``INIT_CYCLES`` (I) is the number of init words per pattern, stored saturated to
the range 4 to 15.

In a compressed session the MISRs, the comparator, the interval snapshots and vote, the
golden check and the fence mask are held off. ``LOW_TOGGLE`` and ``RESEED_CFG`` have no
effect. The start rule on ``COMPARE_ENABLE`` and ``GOLDEN_ENABLE`` does not apply, and
every other start rule does.

Compressed session
~~~~~~~~~~~~~~~~~~

A compressed session walks through QUIESCE, HOLD, SWITCH and SEED as an LBIST session
does, except that SEED loads no seed. It then enters the SYNC phase (code 10) and waits
for the start word 0xC3A5 on ``tester_lbist_chan``. From the start word on, everything
the block does at the channels is on one grid of four core cycles that the tester
controls, so neither the TCK crossing nor the quiesce acknowledge moves it. The watchdog
runs in SYNC, so a start word that never comes ends the session through the watchdog
(with ``WATCHDOG_LIMIT`` 0 the session waits for an abort). An abort in SYNC goes
through RESTORE, as from SEED. After the last pass the session goes through CHECK,
RESTORE and RELEASE as an LBIST session does, and ends with result pass and no error
class. Its CHECK has no vote and no golden check, so with the last shift pulse of pass N
on edge P, RESTORE begins on edge P + S + 2 and the resets are asserted on P + S + 5. It
sets no bit of ``ERROR.SIGNATURE``, ``FENCE`` or ``COUNT_FAIL``, and ``SIGNATURE``,
``FIRST_FAIL``, ``VOTE_FAIL``, ``HIST_STATUS`` and the fail FIFO stay as SEED cleared
them.

The tester must drive a word other than the start word until ``STATUS.PHASE`` shows
SYNC (it can poll the status TDR), and then change its channel words every four core
cycles, with word 0 the start word. Let Z be the first core edge in SYNC at which the
block's channel input register holds the start word, that is, the start word was on the
pins before edge Z. An edge counts as in SYNC when ``STATUS.PHASE`` shows SYNC in the cycle
that follows it. The block takes channel word m (m = 1, 2, ...) from its input
register at edge Z + 4m + 1, and ``lbist_tester_strobe`` is high in the core cycle that
ends at that edge, for every word that the block uses. Period m is the four core cycles
ending at edge Z + 4m + 4.

The session is a sequence of N + 1 frames, one per pass, with no gaps between them and
the first starting at period 1. Let S be the settle value and C = ceil((2S - 1) / 4).

=========  ===================================================================
pass       periods of its frame, in order
=========  ===================================================================
0          2E mask periods, I init periods, L shift periods
1 to N-1   C capture periods, 2E mask periods, I init periods, L shift periods
N          C capture periods, 2E mask periods, L shift periods (no word taken)
=========  ===================================================================

A word is taken in every mask and init period and in the shift periods of passes 0 to
N - 1. No word is taken in capture periods or in the shift periods of pass N, and the
strobe stays low there. The frame of pass N is the mask-only frame that carries the
masks of the final unload. An abort ends the schedule. The strobe is low from the second
cycle in which ``STATUS.PHASE`` shows RESTORE, and no word taken after the phase changed
reaches the ring generator or the mask stream.

In shift period m, the shift pulse falls on edge P = Z + 4m + 3, and the shift period
timing of section "Shift period" holds (``lbist_chain_scan_in`` changes at P - 2 and
scan-out is sampled at P - 1). The capture window that follows the last shift pulse P of
a pass has the timing of section "Capture window" (scan enable falls at P + 1, launch at
P + 1 + S, capture at P + 2 + S, scan enable rises at P + 3 + S), padded with idle cycles
to the end of the C capture periods. There are no pulses in mask and init periods, and
scan enable stays high through them.

Over the whole session the block takes 2E (N + 1) + (I + L) N words. For example, with
N = 2, L = 16, E = 1, I = 4 and S = 8 (C = 4), the frames take 22, 26 and 22 periods,
and the last shift pulse of pass 2 falls on edge Z + 4 * 70 + 3.

Decompressor
~~~~~~~~~~~~

For every pattern (pass 0 to N - 1), the ring generator state x is cleared to 0 before
the frame's first init word. Then for each of the I init words and each of the L shift
words w in order:

1. for shift word k (k = 0 to L - 1), the stimulus of shift cycle k is formed from the
   phase shifter outputs of x, as in section "Stimulus" step 3 with every hold bit
   following,
2. x = A x XOR B w, where B puts bit c of the word into stage ``PRPG_INJECT_STAGE[c]``.

So the stimulus of shift cycle k depends on the I init words and shift words 0 to k - 1,
and the last shift word reaches no chain. In pass N, x is cleared and takes no word, so
its stimulus is 0 in every shift cycle. Low toggle never applies in compressed mode. A
cube is defined over the 31,744 distinct stimulus cells (60 cluster-class chains and 64
shared chains of 256 cells), and a cluster-class cell stands for that cell in every
cluster.

Mask stream
~~~~~~~~~~~

The 2E mask words of a frame carry E mask-stream entries for the unload of the same
pass, that is, the response of the previous pattern. Entry e is formed from words 2e
(bits 15 to 0) and 2e + 1 (bits 31 to 16) and has the layout of a mask window entry
(section "Mask window entry"), with bits 31 to 24 ignored. A chain is masked in a shift
cycle of a compressed session when its static mask bit is set, when a valid window
entry covers it, or when a valid mask-stream entry of the current frame covers it.
Entries apply only to the pass whose frame carried them. A cycle with every chain
masked is legal.

Output channels
~~~~~~~~~~~~~~~

In shift cycle k of passes 1 to N, output channel j is the XOR of compactor bit j of
the shared partition and of every cluster set in ``CHAN_CLUSTER_ENABLE``, with the
compactor words formed as in section "Response path" (masked chains contribute 0). The
word of the shift cycle whose pulse falls on edge P is on ``lbist_tester_chan`` from
edge P + 5 to edge P + 9. At every other time, including pass 0, capture, mask and init
periods and the whole of an LBIST session, ``lbist_tester_chan`` is 0. An abort does not
cut a word short: the word of every shift pulse that fell before the abort took effect
is on the channels for its full four cycles, and no later word follows.

Fault-free clusters cancel in pairs, so a channel carries the shared partition's
response plus any difference between the enabled clusters, which is what the tester's
expected data describe. A defect at the same cell of an even number of enabled clusters
cancels too, so to see a defect common to every cluster the tester enables an odd
number of clusters. Because cluster and shared compactor columns are disjoint, an error
in one chain stays visible beside one unmasked unknown value in any other chain. An
unmasked unknown value in a compressed session reaches the channels only, because the
MISRs and the comparator are held off.

TAP
~~~

The TAP follows IEEE 1149.1 with a 4-bit instruction register. ``trst_n`` resets it
asynchronously, and five TCK cycles with TMS high reach Test-Logic-Reset from any state.
TDI and TMS are sampled on the rising edge of ``tck``, and ``tdo`` changes on the
falling edge. ``tdo_en`` is high while the controller is in Shift-IR or Shift-DR, and it
changes with ``tdo`` on the falling edge of ``tck``.
Capture-IR loads 0b0001. Registers shift least significant bit first.

=============  ==========  ==========================================================
instruction    code        data register
=============  ==========  ==========================================================
IDCODE         0b0001      32 bits, parameter ``TAP_IDCODE`` (default 0x1574B001),
                           selected in Test-Logic-Reset
REG_ACCESS     0b1000      46 bits, register access
STATUS         0b1001      32 bits, block status, shifted-in bits ignored
BYPASS         0b1111      1 bit, captures 0; every other code selects BYPASS too
=============  ==========  ==========================================================

REG_ACCESS shifted in:

=========  =======  =============================================================
bits       field    meaning
=========  =======  =============================================================
[31:0]     DATA     write data
[43:32]    ADDR     register byte address, as ``apb_paddr``
[45:44]    OP       0 no access, 1 read, 2 write, 3 no access
=========  =======  =============================================================

Update-DR with OP read or write issues one register access with all byte strobes set,
unless an access is still outstanding (the update is then ignored) or the core is in
reset (the access completes at once with status CORE_RESET). An update with OP 0 or 3
issues nothing and is the way to poll. Capture-DR loads the outcome of the last access:

=========  =======  =============================================================
bits       field    meaning
=========  =======  =============================================================
[31:0]     RDATA    read data of a read that completed with OK, 0 otherwise
[34:32]    STATUS   0 NONE, 1 OK, 2 ERROR, 3 PENDING, 4 CORE_RESET, 5 DISCARDED
[45:35]             0
=========  =======  =============================================================

NONE means no access since the TAP was reset. OK and ERROR mean that the access
completed, ERROR where APB would have seen ``apb_pslverr`` (a write then changes
nothing). PENDING means the access is outstanding. It is read from the TCK edge after
Update-DR until the falling edge of ``tck`` that follows rising edge F + 2, where F is
the rising edge on which the TCK side's synchronized acknowledge goes low at the end of
the handshake. The two extra edges give the TCK side time to see a core reset that met
the handshake. A capture on edge F + 2 therefore still reads PENDING, and one on
edge F + 3 reads the outcome. After a TAP reset that met the access, PENDING can last up
to two rising edges longer. While the core clock has an edge in every TCK period, no
reset meets the access and the register file keeps it waiting at most one core cycle
(as behind an APB access), the outcome of an access is read within 18 rising edges of
``tck`` after its Update-DR. CORE_RESET means the access was issued while the core was in
reset, or the core was reset while it was outstanding, and all its effects were removed
by that reset. DISCARDED means the TAP was reset while the access was outstanding: the
access took effect exactly once and its response was dropped.

The STATUS register captures:

=========  ================  ====================================================
bits       field             meaning
=========  ================  ====================================================
[0]        BUSY              as ``STATUS.BUSY``
[4:1]      PHASE             as ``STATUS.PHASE``
[6:5]      RESULT            as ``STATUS.RESULT``
[10:7]     ERROR             as ``ERROR[3:0]``
[11]       START_ALLOWED     as ``STATUS.START_ALLOWED``
[12]       CORE_RESET        the core is in reset
[13]       ACCESS_PENDING    a register access is outstanding
[14]       MEMORY            as ``ERROR.MEMORY``
[15]       CHAIN_BUSY        as ``STATUS.CHAIN_BUSY``
[16]       IMAGE             as ``ERROR.IMAGE``
[17]       STORED_ALLOWED    as ``STATUS.STORED_ALLOWED``
[31:18]                      0
=========  ================  ====================================================

Bits 11 to 0 and 14 to 17 come from a snapshot that the crossing refreshes continuously.
At Capture-DR the snapshot is no older than 8 TCK periods, and it reads 0 while the core
is in reset.

Register access from the TAP
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A TAP access crosses into the core by a four-phase request and acknowledge through
synchronizers. The address and data are stable while the request is high, and the
response crosses back the same way. In the core the access behaves exactly as an APB
access to the same register, with the TAP's own outcome in place of ``apb_pslverr``, and
a write to ``CTRL.START`` starts a session under the same rules. When an APB access and a
TAP access reach the register file in the same core cycle, the APB access is served
first and the TAP access in the next cycle. A TAP configuration write that is served in
the same cycle as a session start from APB or the scheduler is locked (section
"Locking"), completes with ERROR and changes nothing, and the session uses the old value.
A TAP write served in the cycle after an APB start is locked because the session has
started.

Each master reads the fail FIFO and the history through its own copies, so that reads
from APB and the TAP can interleave:

* A read of ``FAIL_ENTRY_LO`` copies the head entry into the master's own holding
  register (invalid when the FIFO is empty) and returns its LO half. A read of
  ``FAIL_ENTRY_HI`` by a master whose holding register is valid returns the HI half of
  that copy, pops the head only if no pop has happened since the master's LO read, and
  invalidates the copy. ``FAIL_ENTRY_HI.VALID`` is set when the read popped. A read of
  ``FAIL_ENTRY_HI`` without a valid copy reads and pops the head as in section "Fail
  entry". The clear of the FIFO in SEED counts as a pop, also in the cycle of the LO
  read, and so does a pop by the other master.
* Each master has its own ``HIST_INDEX``, ``HIST_DATA_LO`` and ``HIST_DATA_HI``. A write
  to a master's ``HIST_INDEX`` fills only that master's data registers, with the timing
  of section "Intervals and history".

For example, APB reads ``FAIL_ENTRY_LO`` of entry E1, the TAP reads ``FAIL_ENTRY_LO`` of
E1, APB reads ``FAIL_ENTRY_HI`` (E1 with VALID set, E1 popped), and the TAP reads
``FAIL_ENTRY_HI``, which returns the PATTERN of E1 with VALID clear and pops nothing. The
head is then E2, which neither master has lost.

Every other register is shared by the two masters.

Resets in the hybrid build
~~~~~~~~~~~~~~~~~~~~~~~~~~

``trst_n`` and the Test-Logic-Reset state reset the TAP controller, the instruction
register and the data registers, and set the REG_ACCESS status to NONE when the reset
begins. They never clear an outstanding request or its address and data. The TCK side
holds them until the acknowledge arrives, then drops the request, discards the response
and sets the status to DISCARDED. This also holds when the acknowledge had already
arrived, for as long as REG_ACCESS still reads PENDING, and when ``trst_n`` is still low
as the acknowledge arrives, in which case the status reads DISCARDED from the first
rising edge of ``tck`` after ``trst_n`` rises. A TAP reset that begins once REG_ACCESS
no longer reads PENDING sets NONE. A TAP reset never changes a core register or a
running session. The access of an Update-DR is issued on the first rising edge of
``tck`` after the edge on which the controller enters Update-DR. When ``trst_n`` falls
before that issuing edge, the access is not issued.

A core reset alone is seen by the TCK side through a reset synchronizer that asserts
asynchronously, so the request drops at once. An access whose request or acknowledge is
high at that moment is completed with status CORE_RESET within four rising edges of
``tck``. A core reset that falls after both are low, while REG_ACCESS still reads
PENDING, ends the access either with CORE_RESET or with the outcome it would have had
without the reset. The TCK side counts the core as in reset until the fourth rising edge
of ``tck`` after ``rst_core_n`` rises (the fifth when the release meets a rising edge).
An access whose issuing edge falls before that edge completes at once with CORE_RESET
and is not executed, and one whose issuing edge is that edge or a later one is executed. After a core reset the core ignores a request until it has seen the
request low, so no access is executed twice or invented. When a TAP reset and a core
reset both meet one outstanding access, the status reads NONE if the core reset came
before the core acknowledged the access, and DISCARDED or NONE otherwise, depending on
whether the TCK side took the acknowledge before it saw the core reset. The core reset
also sets every hybrid-only register, the channel input and output registers and
``lbist_tester_strobe`` to their reset values, while the TAP controller and its
registers keep their state.

A core reset lands at any time relative to ``tck``. A REG_ACCESS capture on the rising
edge of ``tck`` where it lands reads either PENDING or the status that follows, never a
mix of the two, and the status that follows is one of the outcomes above. The STATUS
register's bits 11 to 0 captured on that edge are undefined, because the snapshot is
being cleared. The capture on the next rising edge reads them settled.

Channel pins
~~~~~~~~~~~~

``tester_lbist_chan`` is registered at the pins on every core edge, and
``lbist_tester_chan`` and ``lbist_tester_strobe`` leave from registers. The TAP pins are
in the TCK domain. The block's timing constraints give TCK as 50 MHz and asynchronous to
``clk_core``.

Memory BIST
-----------

The block also tests the accelerator's register files and global-buffer banks and
repairs failing words in the field. The integrator places a collar (``wkl_mbist_collar``)
between each macro and the accelerator logic that uses it, on the macro side of the
partition's bound logic. An MBIST session is a second session type. It quiesces and
holds the accelerator as an LBIST session does, but it leaves the partition clocks
functional, shifts no chain and resets no partition. The controller sends a march
algorithm to every collar as a stream of commands, one operation per core cycle per
class. Each collar forms its own data, compares its reads and returns one fail bit, and
it keeps its own repair, so only a narrow command goes out and one bit per collar comes
back. Macro contents are destroyed, and the session-done interrupt tells the driver to
reload them.

Positions and classes
~~~~~~~~~~~~~~~~~~~~~

Each partition has 32 collar positions (``MBIST_POSITIONS``). Position j of every
cluster holds the same macro, so the 16 clusters form the *cluster class* and receive
identical commands, and the shared partition is a class of its own with its own
positions. A position without a collar has its fail bit tied to 0 by the integrator
and has no repair-chain segment. Positions are tested when they are set in ``MBIST_POS_CLU`` (cluster class) or
``MBIST_POS_SHR`` (shared partition). The depth registers give each class the number of
addresses the controller counts (D_c and D_s, 1 to 4,096). A collar takes operations
only at addresses below its own depth, so a class depth is normally set to the deepest
macro of the class.

Integration rules
~~~~~~~~~~~~~~~~~

* Every collar and every register stage on a collar path runs on its partition clock
  ``lbist_part_clk[p]`` ahead of any PE clock gate, and none of them is a scan cell.
* ``rst_core_n`` drives each collar's core reset and resets the valid, shift, capture
  and update bits of every stage. Each collar also has its own power-on reset.
* Exactly ``MBIST_STAGES`` register stages are placed on every path between the block
  and a collar: ``lbist_mem_cmd``, ``lbist_mem_active`` and ``lbist_mem_chain`` (control
  and the data from the block) on the way out, ``mem_lbist_fail`` and
  ``mem_lbist_chain`` on the way back. Every partition has the same count.
* ``lbist_mem_active[p][j]`` goes to the collar at position j of partition p only.
* The repair chain of partition p runs from ``lbist_mem_chain[p].data`` through the
  collars of partition p in ascending position to ``mem_lbist_chain[p]``.
* The collar's bound logic blocks the accelerator's writes into the collar while
  ``lbist_part_macro_wblock[p]`` is high. Test operations enter the collar behind it.

Starting an MBIST session
~~~~~~~~~~~~~~~~~~~~~~~~~

An MBIST session is started by a ``CTRL.MBIST_START`` write from APB or the TAP, or by
the scheduler. The start rules of section "Starting a session" apply, without the rule
on ``GOLDEN_ENABLE`` and ``COMPARE_ENABLE``, and a start from any source is refused
while a repair-chain operation runs. ``COMP_CFG.COMPRESSED`` has no effect on an MBIST
session. An accepted start increments ``COUNT_RUN`` and ``COUNT_MBIST`` and sets
``STATUS.MBIST``, which stays set until an LBIST or a stored-pattern session starts. The
registers marked L are locked during an MBIST session as during an LBIST session.

``MBIST_SCHED.EVERY`` and ``STORED_SCHED.EVERY`` set the type of the sessions the
scheduler starts (section "Scheduler"). With both at 0 every scheduled session is an
LBIST session.

Phases of an MBIST session
~~~~~~~~~~~~~~~~~~~~~~~~~~

An MBIST session walks through QUIESCE, HOLD, MARCH, COLLECT, COMMIT and RELEASE.

* QUIESCE is as in an LBIST session.
* HOLD engages the wrappers, sets ``lbist_part_macro_wblock`` on every partition and
  ``lbist_clu_pe_clk_force`` on every cluster. ``lbist_part_iso``,
  ``lbist_part_macro_hold`` and ``lbist_part_se`` stay low, and the partition clocks and
  resets stay functional for the whole session. The PE clock force stays on until
  RELEASE, so that an idle PE's data-gating clock gate never stops a register file.
* MARCH begins on edge M = H + 3, where H is the edge on which HOLD began (section
  "Phases"). From edge M, ``lbist_mem_active[p][j]`` is high for every
  position set in the position mask of its class, and START (START_FRESH when
  ``MBIST_CFG.FRESH`` is set) is on ``lbist_mem_cmd`` of every partition for one cycle.
  Pass 1 runs, then pass 2 when pass 1 saw a fail (section "Command schedule").
* COLLECT sends the nine status queries (section "Status queries").
* COMMIT sends COMMIT when ``MBIST_CFG.REPAIR`` is set, and DISCARD otherwise, and waits
  until every collar has seen its active level fall.
* RELEASE releases the wrappers, drops the PE clock force, the macro write block and the
  quiesce request on the edge it begins, and waits for the acknowledge to fall as in an
  LBIST session, with the same release timeout.

``STATUS.PHASE`` shows MARCH from edge M, COLLECT from the edge the first query leaves,
COMMIT from the edge COMMIT or DISCARD leaves, and RELEASE from the edge it begins
(section "Command schedule").

The fail map, the memory fail FIFO, its drop count and ``MBIST_STATUS.PASS2`` clear on
edge M, so a session aborted before MARCH leaves them as the previous session left them.
``lbist_chain_scan_in`` keeps its last value for the whole session, and every
``lbist_part_se`` stays low, which is what makes that value harmless. ``FENCE`` does not
keep a cluster out of an MBIST session.

In an LBIST session, and outside sessions, every active level and command valid bit is
low, and ``lbist_part_macro_wblock`` keeps the accelerator's scan-driven writes away from
the collars during LBIST sessions. An LBIST session therefore changes no committed
repair, chain segment, spare word or macro word.

March table
~~~~~~~~~~~

The algorithm is a table of M elements (``MARCH_LENGTH``, stored saturated to the range
1 to 8). Element e is register ``MARCH_ELEMe``:

=========  ==========  ============================================================
bits       field       meaning
=========  ==========  ============================================================
[2:0]      OPS         operations per address n_e, stored saturated to 1 to 6
[3]        DOWN        address order: 0 up (0 to D - 1), 1 down (D - 1 to 0)
[4]        PAUSE       a retention pause follows the element
[8 + 2i]   WRITE_i     operation i writes (1) or reads and compares (0), i = 0 to 5
[9 + 2i]   INVERT_i    operation i uses inverted data
=========  ==========  ============================================================

The reset values hold March C-, {up w0; up (r0, w1); up (r1, w0); down (r0, w1);
down (r1, w0); up r0}, which is 10 operations per address:

===========  ============  ===========
register     reset value   element
===========  ============  ===========
MARCH_ELEM0  0x00000101    up w0
MARCH_ELEM1  0x00000C02    up r0, w1
MARCH_ELEM2  0x00000602    up r1, w0
MARCH_ELEM3  0x00000C0A    down r0, w1
MARCH_ELEM4  0x0000060A    down r1, w0
MARCH_ELEM5  0x00000001    up r0
MARCH_ELEM6  0x00000001    up r0 (unused at M = 6)
MARCH_ELEM7  0x00000001    up r0 (unused at M = 6)
===========  ============  ===========

A retention pause is ``PAUSE_LENGTH`` core cycles with no operation of that class. A
pause of length 0 takes no cycle.

Backgrounds
~~~~~~~~~~~

``MBIST_CFG.BACKGROUNDS`` selects the data backgrounds, bit b for background code b.
A pass runs the whole table once for every selected background in ascending code order.
A mask of 0 runs the solid background alone.

A collar of width W and ``WORDS_PER_ROW`` R (a power of two) places bit i of the word
at address a in row r = floor(a / R) and physical column c = i R + (a mod R). The data
written and expected for bit i is f(b, a, i) XOR v, where v is the operation's INVERT
bit and f is:

======  ================  ======================
code b  background        f(b, a, i)
======  ================  ======================
0       solid             0
1       checkerboard      (r + c) mod 2
2       row stripe        r mod 2
3       column stripe     c mod 2
======  ================  ======================

For example, with W = 4 and R = 2, address 5 lies in row 2 and its bits in columns 1,
3, 5 and 7, so the checkerboard writes 0xF with v = 0. Addresses 4, 5, 6 and 7 get 0x0,
0xF, 0xF and 0x0, and the column stripe gives them 0x0, 0xF, 0x0 and 0xF. With R = 1
the column stripe alternates from bit to bit (0xA for W = 4).

Command schedule
~~~~~~~~~~~~~~~~

The two classes run the same algorithm side by side, each over its own depth, with one
operation per core cycle and no gap between operations, addresses, elements or
backgrounds. For each selected background in order, for each element e from 0 to M - 1,
for each address in the element's order, operations 0 to n_e - 1 are sent on
consecutive cycles, and after an element with PAUSE set the class sends nothing for
``PAUSE_LENGTH`` cycles. A class's stream for one pass therefore lasts

  N_x = B (D_x (n_0 + ... + n_{M-1}) + P_L (number of elements with PAUSE set))

cycles, where B is the number of backgrounds, D_x the class depth and P_L the pause
length. For March C- with one background and a depth of 4,096 that is 40,960 cycles.

Both classes start a pass on the same edge. The first operation of pass 1 is on
``lbist_mem_cmd`` from edge M + 1, so operation number i of a class's stream (counting
pause cycles) is on the port from edge M + 1 + i. The class whose stream is shorter
sends nothing after its last operation until the pass ends. Let N = max(N_c, N_s) and
K = ``MBIST_STAGES``. The last operation of pass 1 leaves on edge X_1 = M + N. The fail
bits of pass 1 are all in by edge X_1 + 2K + 5 (section "Round trip"). When any fail
map bit is set by then, PASS2 leaves on edge X_1 + 2K + 8, pass 2 sends the same
streams from edge X_1 + 2K + 9 with the pass flag set, and its last operation leaves
on edge X_2 = X_1 + 2K + 8 + N. ``MBIST_STATUS.PASS2`` is set from the edge PASS2
leaves. Otherwise there is no pass 2 and X_2 = X_1.

COLLECT sends query q (q = 0 to 8) on edge X_2 + 2K + 8 + q, and COMMIT (or DISCARD)
leaves on edge F = X_2 + 2K + 17, which begins the COMMIT phase. The active levels fall
on edge F + 2K + 5, and RELEASE begins on edge F + 3K + 14. ``lbist_mem_cmd[p].valid``
is low in every cycle not named here.

Collar command
~~~~~~~~~~~~~~

``lbist_mem_cmd[p]`` is the packed struct ``mem_cmd_t`` (20 bits). Each partition's
command leaves its own output register, so the 16 cluster commands are identical
copies and the shared partition's differs.

=========  ===========  ================================================================
bits       field        meaning
=========  ===========  ================================================================
[19]       valid        a command is present
[18:16]    op           op code, table below
[15:4]     addr         word address, or the query code in [3:0] of a QUERY
[3:2]      background   background code b
[1]        invert       the operation's INVERT bit
[0]        pass2        the operation belongs to pass 2
=========  ===========  ================================================================

=====  ===========  ========================================================================
op     name         what a collar does with it
=====  ===========  ========================================================================
0      READ         reads address, compares with f XOR invert, returns its fail bit
1      WRITE        writes f XOR invert to address
2      START        begins a session with the pending repair equal to the committed repair
3      START_FRESH  begins a session with an empty pending repair (retired bits kept)
4      PASS2        marks the start of pass 2
5      QUERY        returns the answer to query addr[3:0] on its fail bit
6      COMMIT       commits its pending repair if its session allows (section "Commit")
7      DISCARD      ends the session, committing nothing
=====  ===========  ========================================================================

Fields that an op does not use are 0. A collar ignores every command while its
``lbist_mem_active`` bit is low, and it ignores READ and WRITE at an address at or
above its depth (no macro access, fail bit 0).

Round trip
~~~~~~~~~~

Let a command be on ``lbist_mem_cmd`` from edge T. It reaches the collar's input after
the K stages, from edge T + K, and the collar registers it on edge T + K + 1 and drives
the macro in that cycle. The macro returns read data from edge T + K + 2 (read latency
one), the collar registers the data on edge T + K + 3, compares it with the expected word in
the cycle that follows, and registers the fail bit on edge T + K + 4. The fail bit is on
``mem_lbist_fail`` from edge T + 2K + 4 for one cycle, and the block samples it on edge
T + 2K + 5. A QUERY's answer follows the same timing. The fail of a READ sampled on edge
T + 2K + 5 sets its fail-map bit on edge T + 2K + 6, its memory fail FIFO entry is
written on edge T + 2K + 8 (``MEM_FAIL_STATUS`` counts it and, at the head,
``MEM_FAIL_ENTRY`` shows it from then on), and a fail that is dropped instead is added
to the drop count on edge T + 2K + 9. So the round trip from a command
leaving the block to its fail bit entering it is 2K + 5 edges, 5 at K = 0 and 21 at the
largest K of 8. The controller delays each operation's tag (element, operation, address,
background, pass) by the same count.

Collar
~~~~~~

Parameters of ``wkl_mbist_collar``:

===============  =======  ==================================================================
parameter        default  meaning
===============  =======  ==================================================================
DEPTH            256      words, 2 to 4,096
WIDTH            32       bits per word, 1 to 64
SINGLE_PORT      0        0 for a 1R1W register file, 1 for a single-port bank
WORDS_PER_ROW    1        words in one physical row, a power of two from 1 to 16
SPARES           2        spare words, 0 to 4
POSITION         0        position j within the partition, 0 to 31
===============  =======  ==================================================================

Let A = ceil(log2 DEPTH) be the address width at the macro.

=====================  =====  =============  ========================================================
port                   dir    width          meaning
=====================  =====  =============  ========================================================
clk                    in     1              partition clock
rst_core_n             in     1              core reset, asynchronous, active low
rst_por_n              in     1              collar power-on reset, asynchronous, active low
lbist_mem_active       in     1              MBIST-active level of this position
lbist_mem_cmd          in     20             command, ``mem_cmd_t``
mem_lbist_fail         out    1              registered fail bit or query answer
lbist_mem_chain        in     4              repair-chain control and data in, ``mem_chain_t``
mem_lbist_chain        out    1              repair-chain data out
acc_mem_rd_en          in     1              functional read
acc_mem_rd_addr        in     A              functional read address
mem_acc_rd_data        out    WIDTH          functional read data, one cycle after the read
acc_mem_wr_en          in     1              functional write
acc_mem_wr_addr        in     A              functional write address
acc_mem_wr_data        in     WIDTH          functional write data
mem_macro_rd_en        out    1              macro read
mem_macro_rd_addr      out    A              macro read address
macro_mem_rd_data      in     WIDTH          macro read data, one cycle after the read
mem_macro_wr_en        out    1              macro write
mem_macro_wr_addr      out    A              macro write address
mem_macro_wr_data      out    WIDTH          macro write data
=====================  =====  =============  ========================================================

For a single-port bank the accelerator never asserts both enables in one cycle, the
collar never asserts both macro enables in one cycle and drives the same address on
both macro address ports, and the integrator connects the macro's enable, write enable
and address to ``mem_macro_rd_en | mem_macro_wr_en``, ``mem_macro_wr_en`` and
``mem_macro_wr_addr``.

Functional access
~~~~~~~~~~~~~~~~~

The collar samples ``lbist_mem_active`` on every edge. In a cycle that follows an edge
that sampled it low, the collar passes the accelerator's accesses to the macro
unchanged and applies the committed repair. A spare k is in service when its
VALID bit is set. A read of an address held by a spare in service returns the spare
word, and a write to it writes both the spare word and the macro word. The match is
formed from the address in the access cycle and registered, so the read path gains only
a multiplexer after the macro. When two spares hold one address (possible only after a
repair-chain update), the lower-numbered serves the read and both take the write. A read
and a write of one spare in the same cycle return the old spare word. In a cycle that follows an
edge that sampled the active level high, the accelerator's accesses are ignored and
``mem_acc_rd_data`` is undefined. Spare words, like the macro, have no reset.

Repair state
~~~~~~~~~~~~

Each collar keeps, per spare k, a committed repair (VALID, RETIRED, ADDR) and a pending
repair with the same fields. The committed repair and the chain shift register are reset
only by the collar's power-on reset. The pending repair, the session state, the status,
the valid bits of the collar's pipeline and its fail bit are reset by either reset. The
data registers of the pipeline and the spare words have no reset. A spare is free in the pending repair when both its VALID and its
RETIRED bits are clear.

The power-on reset also makes the collar *sit out* until it next takes START or
START_FRESH, so every collar sits out from power-on to its first session. A collar that
sits out ignores READ, WRITE, PASS2 and COMMIT, never accesses its macro for a test
operation, and answers 1 to the UNREPAIRABLE query and 0 to every other query. It gives
that answer also while its power-on reset is still asserted, because the answer path
runs on the core reset alone. The first command other than START that reaches it after
the reset has ended sets its UNREPAIRABLE status bit. Section "Abort" of this chapter
gives what this means for a session.

START copies the committed repair into the pending repair. START_FRESH does the same
with every VALID bit cleared, so retired spares stay retired until the collar's
power-on reset. Both clear the collar's session state: the *starting* VALID bit of every
spare (set to the pending VALID bit just loaded), the *new* and *confirmed* bits of every
spare, the pass-2 mark, and the status (FAIL, UNREPAIRABLE and the first failing bits).

The repair applied to test operations is the starting repair in pass 1 (spare k in
service when its starting VALID bit is set, at its ADDR) and the pending repair in pass 2.
So a spare allocated in pass 1 never serves a read in pass 1. A test write to an address
served by the applied repair writes the spare word and the macro word. A test read of
such an address returns the spare word, and any other read returns the macro word.

Compare and allocation
~~~~~~~~~~~~~~~~~~~~~~

Every READ is compared with its expected word in the cycle after the data returns, and
the result is the fail bit. A failing read with FAIL clear sets FAIL and stores the
XOR of the returned word and the expected word as the first failing bits. In pass 1 a
failing read at address a then acts on the pending repair, evaluated after any change
made by an earlier read:

1. When the read was served by spare s of the starting repair and pending spare s is
   still VALID, the lowest-numbered free spare n, if there is one, takes a (VALID and
   *new* set, ADDR = a), and spare s loses VALID and gets RETIRED in the same cycle.
   With no free spare nothing changes and s stays in service.
2. Otherwise, when no pending spare is VALID at a, the lowest-numbered free spare, if
   there is one, takes a (VALID and *new* set). With none left, a stays unrepaired.
3. Otherwise nothing changes.

In pass 2 nothing is allocated. A failing read sets UNREPAIRABLE, and that is the only
way a collar becomes unrepairable. A pass-2 READ of an address held by a *new* pending
spare k also compares the macro word behind the spare with the same expected word, and
a mismatch there sets *confirmed* for spare k without making the fail bit high. This
holds for every *new* spare that holds the address, also one behind a lower-numbered
spare that serves the read. PASS2
sets the pass-2 mark.

After pass 2, a *new* spare with *confirmed* set is *kept*, and a *new* spare with
*confirmed* clear is *released* as transient, so a one-read corruption costs no spare.
Without the pass-2 mark no spare is kept or released.

Commit
~~~~~~

On COMMIT a collar with UNREPAIRABLE clear copies its pending repair into the committed
repair, with VALID cleared on every spare that is *new* and not *kept*. A collar with
UNREPAIRABLE set changes nothing, whatever the other collars do. DISCARD, and an active
level that falls without a COMMIT, leave the committed repair unchanged. The committed
repair changes only on COMMIT and on a repair-chain update. A COMMIT on
``lbist_mem_cmd`` from edge F changes it on edge F + K + 2, the edge after the collar
registers the command.

Status queries
~~~~~~~~~~~~~~

The controller learns each collar's outcome by queries, so the bus stays one bit per
collar. A QUERY is answered on the collar's fail bit with the round trip of a read. All
collars answer at once, so each query returns one 32-bit vector per partition.

=====  ===============  =============================================================
code   query            answer
=====  ===============  =============================================================
0      UNREPAIRABLE     UNREPAIRABLE is set, or the collar sits out
1..4   KEPT k           spare k = code - 1 exists and is *kept*
5..8   RELEASED k       spare k = code - 5 exists and is *released*
=====  ===============  =============================================================

Answers are taken from the collar's state when the query reaches its input register,
which is after the last compare of the passes. Query answers never enter the fail map or
the memory fail FIFO.

Session outcome
~~~~~~~~~~~~~~~

When COLLECT has run, a collar is *failed* when its UNREPAIRABLE answer is 1, or when
``MBIST_CFG.REPAIR`` is clear and one of its KEPT answers is 1. Let R be the number of
KEPT answers of collars that are not failed, and T_r the number of RELEASED answers.

=========  ===========================================================================
result     when
=========  ===========================================================================
fail       a collar in any partition is failed
repaired   no collar is failed, ``REPAIR`` is set and R > 0
pass       otherwise (also when every pass-1 fail turned out transient)
aborted    the session was aborted, or its release timed out
=========  ===========================================================================

``MBIST_STATUS.RESULT`` shows 1 pass, 2 repaired, 3 fail or 4 aborted (0 before the
first MBIST session), and ``STATUS.RESULT`` shows pass for pass and repaired, fail and
aborted as for an LBIST session. A fail result sets ``ERROR.MEMORY`` and increments
``COUNT_FAIL``. Every cluster that holds a failed collar is set in ``FENCE``. A failed
collar in the shared partition sets ``ERROR.MEMORY`` and fences nothing. On the edge
that begins RELEASE, ``COUNT_REPAIR`` grows by R when ``REPAIR`` is set and
``COUNT_TRANSIENT`` by T_r. The result, the error classes and the fence are posted when
the session ends.

An aborted MBIST session sets ``ERROR.ABORT`` (and ``ERROR.WATCHDOG`` or
``ERROR.PARITY`` by its cause) and increments ``COUNT_ABORT``. Neither repair counter
changes. When the abort came in MARCH or COLLECT, no collar commits, so every cluster
with a bit set in its fail map word is fenced, and any set bit of the fail map, the
shared word included, sets ``ERROR.MEMORY``. An abort in QUIESCE or HOLD fences nothing
and sets no ``ERROR.MEMORY``, since the fail map still holds the previous session's
fails.

When the release times out (section "Phases"), the commit has already happened. The
committed repairs stand and the repair and transient counters count them. The session
follows the LBIST rule: result aborted, ``ERROR.WATCHDOG`` and ``ERROR.ABORT``, and
``COUNT_ABORT``. The fence and ``ERROR.MEMORY`` are set as for the completed outcome.

The watchdog restarts on every edge from M + 1 to the edge F on which COMMIT or DISCARD
leaves, because in every cycle of MARCH and COLLECT a command leaves, a pause runs or
the session waits for fail bits. It does not act from F on. So in an MBIST session the
watchdog can fire only in HOLD (section "Abort"). With ``WATCHDOG_LIMIT`` at 1 or 2 it
fires on edge H + 1 or H + 2, and the session is aborted in HOLD on edge H + 2 or H + 3
and ends as in section "Abort". Its outcome is:

* ``STATUS.RESULT`` aborted (3) and ``MBIST_STATUS.RESULT`` aborted (4),
* ``ERROR.WATCHDOG`` and ``ERROR.ABORT`` set, and no other class, so no
  ``ERROR.MEMORY``,
* ``COUNT_RUN``, ``COUNT_MBIST`` and ``COUNT_ABORT`` one higher, and ``COUNT_FAIL``,
  ``COUNT_SKIP``, ``COUNT_REPAIR`` and ``COUNT_TRANSIENT`` unchanged,
* ``FENCE`` unchanged, and ``IRQ_STATUS.DONE`` set,
* no START leaves and no active level rises, so every collar and its committed repair
  are untouched, and the fail map, the memory fail FIFO, its drop count and
  ``MBIST_STATUS.PASS2`` stay as the previous session left them.

With a limit of 0 or of 3 or more the session reaches MARCH on edge H + 3 and the
watchdog never ends it.

Fail map
~~~~~~~~

``MBIST_FAIL_MAP0`` to ``MBIST_FAIL_MAP16`` hold a sticky bit per partition and
position: bit j of register p is set when the collar at position j of partition p
returned a fail bit for a READ in either pass of the current or last MBIST session. No
fail is ever lost from the map, whatever the FIFO does.

Memory fail FIFO
~~~~~~~~~~~~~~~~

Every fail bit of a READ is also a candidate entry for the 64-entry memory fail FIFO.
An entry is 31 bits, read in ``MEM_FAIL_ENTRY``:

=========  ===========  ===========================================================
bits       field        meaning
=========  ===========  ===========================================================
[11:0]     ADDRESS      word address of the failing read
[14:12]    OPERATION    operation index i within the element
[17:15]    ELEMENT      element index e
[19:18]    BACKGROUND   background code b
[20]       PASS2        0 pass 1, 1 pass 2
[25:21]    POSITION     position j
[30:26]    PARTITION    partition p (16 for the shared partition)
[31]       VALID        the FIFO was not empty (the read popped)
=========  ===========  ===========================================================

The FIFO takes at most one push per core cycle. Of the fails sampled on one edge, the
one with the lowest partition, and within it the lowest position, is pushed, and every
other one is dropped. A fail that meets a full FIFO is dropped too. Each dropped fail
increments the drop count in ``MEM_FAIL_STATUS`` (saturating at 0xFFFF). A read of
``MEM_FAIL_ENTRY`` pops the head and returns 0 when the FIFO is empty. A pop and a push
in the same cycle both take effect, also when the FIFO is full. Each master reads a
whole entry in one access, so APB and TAP reads can interleave.

Repair chain
~~~~~~~~~~~~

Each partition has one serial repair chain through its collars, so software can save
the committed repairs to non-volatile memory and restore them after power-on. A collar's
segment has L_s = 2 + W + S (A + 2) bits for width W, S spares and address width A.
Numbered from the chain input end of the segment:

=====================================  ===================================================
segment bits                           content
=====================================  ===================================================
0                                      FAIL, a READ failed in the last session
1                                      UNREPAIRABLE
2 to W + 1                             first failing bits, bit i at 2 + i
2 + W + k (A + 2)                      spare k VALID (k = 0 to S - 1)
3 + W + k (A + 2)                      spare k RETIRED
4 + W + k (A + 2) + m                  spare k ADDR bit m (m = 0 to A - 1)
=====================================  ===================================================

A shift moves every bit one place away from the chain input, and bit L_s - 1 of a
segment moves to bit 0 of the next. So the first bit out of a chain after a capture is
the top address bit of the last spare of the highest position. For example, a collar of
width 32, depth 256 and two spares has a segment of 54 bits.

The chain is driven through ``lbist_mem_chain[p]`` (``mem_chain_t``: [3] capture,
[2] update, [1] shift, [0] data) for the partition in ``CHAIN_SELECT`` (a value above
16 selects none). A write to ``CHAIN_SELECT`` fails while ``STATUS.CHAIN_BUSY`` is high, and it is taken
while a session runs.
On capture every segment loads its committed repair and its status.
On update every segment copies its spare fields into the committed repair, and the
status bits are ignored. A chain that is part way through a shift never changes a live
repair. Chain controls act whatever the active level.

The spare fields are the VALID, RETIRED and ADDR bits of every spare, so an update
rewrites the RETIRED bits as well, in either direction. A RETIRED bit shifted in as 1
retires that spare, and one shifted in as 0 returns it to use: with VALID also 0 the
spare is free again from the next START, and with VALID 1 it serves its address at
once. RETIRED never takes a spare out of service by itself. A spare with VALID set
serves its address whatever its RETIRED bit, and a spare is free for allocation only
when both bits are clear. This is how software restores the retired spares with the
rest of a repair after a power-on reset, and how it can deliberately give a retired
spare back. Apart from an update, a committed RETIRED bit is set only by a COMMIT that
carries a spare retired in the session (section "Compare and allocation") and cleared
only by the collar's power-on reset. START_FRESH and core resets keep it.

Let W_a be the edge that serves a ``CHAIN_CTRL`` or ``CHAIN_DATA`` write, at the end of
its wait cycle (one edge before the transfer completes).

* ``CHAIN_CTRL.CAPTURE`` or ``UPDATE`` puts its pulse on ``lbist_mem_chain`` from edge
  W_a + 1 for one cycle, and every collar acts on edge W_a + K + 2. A write with both
  bits set fails.
* A ``CHAIN_DATA`` write shifts 32 bits: shift j (j = 0 to 31) is on the port from edge
  W_a + 1 + j with data bit j of the written word, and every segment shifts on edge
  W_a + K + 2 + j. The block samples ``mem_lbist_chain`` for out bit j on edge
  W_a + 2K + 2 + j, and ``CHAIN_DATA`` reads the 32 out bits (bit j as out bit j) from
  edge W_a + 2K + 34, and the previous word until then. Bytes with a clear strobe shift
  in 0.

With ``CHAIN_SELECT`` above 16 the operations take the same time, reach no collar and
shift out 0.

``STATUS.CHAIN_BUSY`` is high from edge W_a until edge W_a + K + 3 for a capture or
update, and until edge W_a + 2K + 34 for a shift. While it is high a session start from
any source is refused (``apb_pslverr``, TAP status ERROR or a counted scheduler skip),
and a chain write fails. A chain write also fails while a session runs (``STATUS.BUSY``)
and in the cycle a session starts, so a scheduler start and a chain write in one cycle
start the session and refuse the write. An abort does nothing to a chain operation. A
core reset stops one: the stage bits clear, the segments keep whatever they hold, the
committed repair is unchanged unless an update had reached the collars, and
``CHAIN_DATA`` reads 0. Software then starts again with a capture.

Abort
~~~~~

An abort of an MBIST session is requested and counted from edge A as in section
"Abort". In QUIESCE and HOLD the steps are undone as in an LBIST session: the wrappers,
PE clock force and macro write block are released and the request withdrawn at once.
An abort on edge M, where MARCH would begin, is taken as one in HOLD, so no START leaves
and no active level rises.

In MARCH and COLLECT the command stream stops. Each class sends its commands as
scheduled (operations, PASS2 and queries) up to and including the one on the port from
edge A + 1, and nothing after it. DISCARD leaves on edge F = A + 2. The last operation
in flight is therefore the one of edge A + 1, and its collar executes it like any
other (section "Round trip"). When it is a failing READ, its fail bit is sampled on edge
A + 2K + 6, it sets its fail-map bit on A + 2K + 7 and writes its FIFO entry on
A + 2K + 9, or is added to the drop count on A + 2K + 10. The active levels fall on the
ports on edge A + 2K + 7 and reach the collars K edges later, on A + 3K + 7, after every
collar has sent the fail bit of its last operation. RELEASE begins on edge A + 3K + 16.
So every operation that left the block is executed, its fail enters the fail map and
the FIFO or the drop count, and no fail is lost or invented by the abort. For the
smallest, default and largest stage counts:

==================================  =========  =========  =========
edge, counted from A                K = 0      K = 2      K = 8
==================================  =========  =========  =========
last operation leaves               A + 1      A + 1      A + 1
DISCARD leaves                      A + 2      A + 2      A + 2
last fail bit sampled               A + 6      A + 10     A + 22
last fail-map bit set               A + 7      A + 11     A + 23
last FIFO entry written             A + 9      A + 13     A + 25
active levels fall at the ports     A + 7      A + 11     A + 23
RELEASE begins                      A + 16     A + 22     A + 40
==================================  =========  =========  =========

These edges hold for ``CTRL.ABORT``. An abort from the pin or a low ``pll_lock`` passes
the two-flop synchronizer and one from a parity error passes one flop before the
sequencer takes it, so each of its edges is two or one later. (The watchdog does not
act from MARCH on, section "Session outcome".) When COMMIT has already left by edge
A + 1, the abort changes nothing and the session completes, and so does an abort in
COMMIT or RELEASE.

The functional-safe state is reached within the same 192-cycle bound as for an LBIST
session (section "Abort"), counted in the same way, at every ``MBIST_STAGES`` value from
0 to 8. The worst MBIST case is an abort in MARCH at K = 8: RELEASE begins 40 cycles
after the abort and drops the wrappers, the PE clock force, the macro write block and
the request on that edge, and the accelerator's 16-cycle acknowledge rule and the
synchronizer add 18, so the state is reached by edge A + 58. ``MBIST_STAGES`` is capped
at 8. Each stage adds 3 cycles to the drain, so the cap leaves the MBIST case far inside
the bound while allowing stages across the widest die. The bound checker of the block
asserts the same 192 cycles for both session types.

A core reset alone in mid-session ends it without a result, as for an LBIST session.
Every active level and command valid bit falls at once, every collar's session state is
reset, and every committed repair and every chain segment is kept.

A collar's power-on reset alone clears its committed repair, its chain segment and its
session state, and the collar sits out until the next START (section "Repair state").
When the reset is asserted in MARCH, or anywhere before the collar takes query 0 of
COLLECT, the session goes on for every other collar, and for this one:

* Every operation in the collar's own pipeline when the reset is asserted is dropped,
  and so is the fail bit that it drives at that moment. Fail bits already on the K
  register stages, which reset with ``rst_core_n`` only, still reach the block and
  enter the fail map and the memory fail FIFO as usual.
* From then on the collar accesses its macro for no operation and returns no fail bit
  for any READ, so no fail-map bit, FIFO entry or drop count comes from it after the
  reset, and no fail is invented from words that the reset kept it from writing.
* It answers 1 to UNREPAIRABLE and 0 to every KEPT and RELEASED query, so the collar is
  failed (section "Session outcome"). The session ends with result fail,
  ``ERROR.MEMORY`` and ``COUNT_FAIL``, and the cluster that holds the collar is set in
  ``FENCE``. A collar of the shared partition sets ``ERROR.MEMORY`` and fences nothing.
  Its spares count in neither ``COUNT_REPAIR`` nor ``COUNT_TRANSIENT``.
* It ignores COMMIT, so its committed repair stays empty. When the reset ended before
  COMMIT, a chain capture after the session shows its UNREPAIRABLE bit set and FAIL
  clear, which no other case gives, and so names the collar.

A fail that the collar found before its reset stays in the fail map, and the failed
outcome covers whatever the reset cut short, so no fail is lost to the session either.
A reset that ends before START reaches the collar leaves it a normal session with an
empty starting repair. One asserted after the collar has taken query 0 acts as a reset
after the session: the outcome stands as the answers gave it, and the collar commits
nothing and keeps an empty committed repair. Software restores a repair lost to a
power-on reset through the repair chain (section "Repair chain").

Controller
~~~~~~~~~~

The controller ``wkl_mbist`` sits in the core beside the sequencer in both builds. Its
ports carry the collar paths of the tops and these internal connections, all on
``clk_core`` and ``rst_n``:

==================  =====  ==================  ============================================
port                dir    type                meaning
==================  =====  ==================  ============================================
clk                 in     logic               core clock
rst_n               in     logic               synchronized core reset
regs_mbist_cfg      in     ``mbist_cfg_t``     MBIST configuration, locked in a session
seq_mbist           in     ``seq_mbist_t``     MARCH entry and discarding abort, pulses
mbist_seq           out    ``mbist_seq_t``     phase, progress, done with outcome
mbist_report_count  out    ``mbist_count_t``   repair and transient counts for the counters
regs_mbist          in     ``regs_mbist_t``    FIFO pop and chain accesses
mbist_regs          out    ``mbist_status_t``  fail map, FIFO head, chain data and busy
lbist_mem_active    out    17x32               as at the tops
lbist_mem_cmd       out    17 ``mem_cmd_t``    as at the tops
mem_lbist_fail      in     17x32               as at the tops
lbist_mem_chain     out    17 ``mem_chain_t``  as at the tops
mem_lbist_chain     in     17                  as at the tops
==================  =====  ==================  ============================================

The controller's parameter is ``MBIST_STAGES``, passed down from the top.

Stored-pattern sessions
-----------------------

A stored-pattern session applies compressed deterministic patterns that are stored in
system memory, so that the faults that pseudo-random patterns miss are reached in the
field too. Both builds have it. The patterns are an *image*: exactly the channel words
that a tester would drive in a compressed session (mask, init and shift words, 16 bits
each), packed four to a 64-bit memory word, with a header, a check word per pattern and
a trailer. The block reads the image through an AXI4 read master into a 128-word
prefetch buffer, and the ring generator, the phase shifter and the mask stream take the
words from the buffer instead of the tester channels. Unlike a compressed session, a
stored-pattern session runs the response path as an LBIST session does: MISRs,
comparator, interval vote, history, golden check and fence.

Starting a stored-pattern session
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stored-pattern session is started by a ``CTRL.STORED_START`` write from APB or the TAP,
or by the scheduler (section "Scheduler"). A start is accepted only when every rule of
section "Starting a session" holds, the rule on ``GOLDEN_ENABLE`` and ``COMPARE_ENABLE``
included, and also these rules of stored-pattern sessions:

* ``IMAGE_STATUS.DRAIN`` is low, so no address is offered and no beat is owed,
* ``IMAGE_STATUS.BUS_RESET`` is low, so the drain stage is out of bus reset,
* ``IMAGE_SIZE`` is at least 128, the size of the header,
* in the hybrid build, ``COMP_CFG.ISO_OFF`` is clear, because the comparator needs
  clusters that capture alike.

``STATUS.STORED_ALLOWED`` shows the conjunction. Like the other rules, these are decided
on the values of the start's own cycle. ``DRAIN`` falls two cycles late (section "Image
registers"), so a start is refused in the cycle whose ending edge accepts the last beat
owed and in the two cycles after it, and one in the third cycle after it is accepted. A
``CTRL`` write whose stored-pattern start is refused fails with ``apb_pslverr`` (TAP
status ERROR).

A start accepted in cycle t shows ``BUSY`` and the phase HEADER from cycle t + 1,
increments ``COUNT_RUN`` and sets ``STATUS.STORED``, which stays set until an LBIST or an
MBIST session starts. On the same edge it clears ``IMAGE_STATUS.CAUSE``,
``IMAGE_STATUS.HEADER_OK``, ``IMAGE_BAD_ADDR_LO``, ``IMAGE_BAD_ADDR_HI`` and
``SKIP_PERIODS``. The registers marked L are locked as in any session.

The header sets the frame in place of ``PATTERNS``, ``SHIFT_LENGTH``,
``COMP_CFG.MASK_ENTRIES`` and ``COMP_CFG.INIT_CYCLES``, and the trailer holds the golden
signatures in place of ``GOLDEN_CLUSTER`` and ``GOLDEN_SHARED``. ``COMP_CFG.COMPRESSED``,
``CHAN_CLUSTER_ENABLE``, ``LOW_TOGGLE``, ``RESEED_CFG`` and the seeds have no effect on a
stored-pattern session. ``SETTLE``, ``COMPARE_ENABLE``, ``CHECK_CFG``,
``QUIESCE_TIMEOUT`` and ``WATCHDOG_LIMIT`` apply as in an LBIST session, and so do the
response settings (``SINGLE_PULSE``, ``PE_FORCE_CAPTURE``, ``CAPTURE_ENABLE``,
``MACRO_BOUND``, the static masks and the window table), which the header must repeat.
A standing parity error refuses the start and aborts the session as for every session
type, although the seeds and golden registers are not used.

Image registers
~~~~~~~~~~~~~~~

``IMAGE_BASE_LO`` and ``IMAGE_BASE_HI`` hold the byte address of the image's first
memory word, with bits 2 to 0 reading 0. ``IMAGE_SIZE`` holds the size of the window
that software grants the image, in bytes and a multiple of 8. The window is the bytes
from ``IMAGE_BASE`` to ``IMAGE_BASE`` + ``IMAGE_SIZE`` - 1, and the block never reads
outside it. ``IMAGE_CFG.ARCACHE`` and ``IMAGE_CFG.ARPROT`` are driven on every burst.

=======  ==========  ==================================================================
bits     field       meaning
=======  ==========  ==================================================================
[3:0]    CAUSE       first image error of the current or last stored-pattern session,
                     0 for none (section "Image errors")
[8]      DRAIN       an address is offered or a beat is owed
[9]      BUS_RESET   the drain stage is in bus reset
[10]     HEADER_OK   the header of the current or last stored-pattern session was
                     accepted
=======  ==========  ==================================================================

``IMAGE_BAD_ADDR_LO`` and ``IMAGE_BAD_ADDR_HI`` hold the byte address of the memory word
that caused the first image error, as given for each cause in section "Image errors",
and 0 when there was none. ``SKIP_PERIODS`` counts the skipped periods of the current or
last stored-pattern session (section "Skipped periods") and saturates at 0xFFFFFFFF.
``CAUSE``, ``HEADER_OK``, the bad address and ``SKIP_PERIODS`` change only in a
stored-pattern session and are cleared when one starts. ``DRAIN`` and ``BUS_RESET`` show
the drain stage through two-flop synchronizers. Outside a bus reset, ``DRAIN`` reads 1
in every cycle in which an address is offered or a beat is owed and in the two cycles
after such a cycle. In a bus reset it reads 0 from edge F + 2 at the latest, and
``BUS_RESET`` follows the timing of section "Resets". ``STORED_SCHED.EVERY`` sets how
often the scheduler runs a stored-pattern session (section "Scheduler").

Image format
~~~~~~~~~~~~

The image lies at ``IMAGE_BASE`` (a byte address, 8-byte aligned) and occupies whole
64-bit memory words. Memory word w is at byte address ``IMAGE_BASE`` + 8w and is
little-endian: bits 7 to 0 are byte 0. A channel word (16 bits, bit c for channel c)
takes a quarter of a memory word. Channel word j of a record is bits
[16 (j mod 4) + 15 : 16 (j mod 4)] of the record's memory word floor(j / 4), so four
channel words share a memory word with the first in the low bits.

The image is, in address order: the header (16 words), records 0 to N - 1 (one per
pattern), record N (the mask-only record of the final unload), and the trailer (2
words). The header is:

======  =========  ==================================================================
word    bits       field
======  =========  ==================================================================
0       [31:0]     identifier, 0x574B5350
0       [47:32]    format version, 1
0       [63:48]    0
1       [15:0]     N - 1, patterns (N from 1 to 65,536)
1       [23:16]    L - 1, shift length (L from 1 to 256)
1       [27:24]    I, init words per pattern, 4 to 15
1       [30:28]    E, mask-stream entries per pattern, 0 to 4
1       [31]       0
1       [32]       SINGLE_PULSE, as ``CLOCK_CFG.SINGLE_PULSE``
1       [33]       PE_FORCE_CAPTURE, as ``CLOCK_CFG.PE_FORCE_CAPTURE``
1       [63:34]    0
2       [16:0]     CAPTURE_ENABLE, as the register
2       [31:17]    0
2       [48:32]    MACRO_BOUND, as the register
2       [63:49]    0
3       [59:0]     static mask of the cluster-class chains, as ``STATIC_MASK_CLU1`` and
                   ``STATIC_MASK_CLU0`` (chain k in bit k)
3       [63:60]    0
4       [63:0]     static mask of the shared chains, as ``STATIC_MASK_SHR1`` and
                   ``STATIC_MASK_SHR0``
5 + k   [31:0]     window entry 2k, as ``WINDOW(2k)`` (k = 0 to 7), bits [31:24] 0
5 + k   [63:32]    window entry 2k + 1, as ``WINDOW(2k+1)``, bits [63:56] 0
13-15   [63:0]     0
======  =========  ==================================================================

N, L, I and E set the frame of the session in place of ``PATTERNS``, ``SHIFT_LENGTH`` and
the compressed configuration. The other fields are the settings that shape the response
and that the trailer's golden signatures assume. The header check compares them with the
registers (section "Header check").

Each record has the same stride of R = ceil((2 + 2E + I + L) / 4) memory words, and
record p (p = 0 to N) starts at memory word 16 + p R. Its channel words, in order, are:

1. the pattern number, p mod 65,536,
2. the 2E mask words (section "Mask stream"),
3. the check word,
4. the I init words,
5. the L shift words,
6. zero padding up to the stride.

The init and shift words of record N should be 0. The block does not use or test them,
but the CRC covers them.

The check word is the CRC-16/CCITT (polynomial 0x1021, initial value 0xFFFF, not
reflected, no final XOR, also known as CRC-16/IBM-3740, whose check value for the ASCII
string "123456789" is 0x29B1) over the pattern number and the 2E mask words, each word
taken most significant bit first. It is the CRC of the bytes of those words in big-endian
order. With E = 0 it covers the pattern number alone.

The trailer starts at memory word T = 16 + (N + 1) R. Word T holds the golden cluster
signature in bits [31:0] and the golden shared signature in bits [63:32]. Word T + 1 holds
the image CRC in bits [31:0] and 0 in bits [63:32]. The image CRC is the usual reflected
CRC-32 (polynomial 0x04C11DB7, reflected 0xEDB88320, initial value 0xFFFFFFFF, final XOR
0xFFFFFFFF, as zlib's ``crc32``) over the bytes of memory words 0 to T in order, each
word byte 0 first. The block computes it on the words as they leave the prefetch
buffer, so it covers the buffer as well as the bus.

The image occupies 8 (16 + (N + 1) R + 2) bytes. For example, with N = 4,096, L = 256,
I = 4 and E = 2 the stride is 67 words and the image takes 2,196,136 bytes.

Worked example
~~~~~~~~~~~~~~

Take N = 2, L = 4, I = 4 and E = 1, so R = ceil(12 / 4) = 3 with no padding, and the
image has 16 + 3 * 3 + 2 = 27 words (216 bytes). The registers hold their reset values
except ``WINDOW0`` = 0x0003021D (cluster-class chain 7, shift cycles 2 and 3), so
SINGLE_PULSE is 0, PE_FORCE_CAPTURE is 1 and both partition masks are 0x1FFFF. Record 1
carries the mask-stream entry 0x00020115 (cluster-class chain 5, shift cycles 1 and 2)
for the unload of pattern 0, and record 2 carries 0x0003000F (shared chain 3, shift
cycles 0 to 3) for the final unload. Record 0's mask words are 0, since pass 0's unload
is not compacted. The init words are 0xA001 to 0xA004 for pattern 0 and 0xA101 to 0xA104
for pattern 1, and the shift words 0xB001 to 0xB004 and 0xB101 to 0xB104. The trailer's
golden signatures 0x89ABCDEF (cluster) and 0x01234567 (shared) are placeholders, not
the signatures of these patterns.

=====  ======  ====================  =============================================
word   offset  value                 content
=====  ======  ====================  =============================================
0      0x000   0x00000001574B5350    identifier, version 1
1      0x008   0x0000000214030001    N - 1 = 1, L - 1 = 3, I = 4, E = 1, PE_FORCE_CAPTURE
2      0x010   0x0001FFFF0001FFFF    CAPTURE_ENABLE, MACRO_BOUND
3      0x018   0x0000000000000000    cluster-class static mask
4      0x020   0x0000000000000000    shared static mask
5      0x028   0x000000000003021D    WINDOW0, WINDOW1
6-15   0x030   0x0000000000000000    WINDOW2 to WINDOW15, reserved words
16     0x080   0x0E10000000000000    record 0: number 0, masks 0 and 0, check 0x0E10
17     0x088   0xA004A003A002A001    record 0: init words
18     0x090   0xB004B003B002B001    record 0: shift words
19     0x098   0x5A24000201150001    record 1: number 1, masks 0x0115 and 0x0002, check 0x5A24
20     0x0A0   0xA104A103A102A101    record 1: init words
21     0x0A8   0xB104B103B102B101    record 1: shift words
22     0x0B0   0x56C10003000F0002    record 2: number 2, masks 0x000F and 0x0003, check 0x56C1
23     0x0B8   0x0000000000000000    record 2: init words, not used
24     0x0C0   0x0000000000000000    record 2: shift words, not used
25     0x0C8   0x0123456789ABCDEF    trailer: golden shared, golden cluster
26     0x0D0   0x00000000596097C8    trailer: CRC-32 of words 0 to 25
=====  ======  ====================  =============================================

Words 6 to 15 each hold 0 (offsets 0x030 to 0x078). Record 0's check word is the CRC-16
of the words 0x0000, 0x0000 and 0x0000, record 1's of 0x0001, 0x0115 and 0x0002, and
record 2's of 0x0002, 0x000F and 0x0003. The CRC-32 is taken over the 208 bytes at
offsets 0x000 to 0x0CF, starting 0x50, 0x53, 0x4B, 0x57, 0x01, 0x00.
With L = 5 instead, the record has 13 channel words and a stride of 4, and three
padding words follow the shift words of every record.

AXI4 read master
~~~~~~~~~~~~~~~~

The read master runs on ``clk_core`` with 64-bit data. Every burst is INCR, with
``lbist_axi_arsize`` 3 and ``lbist_axi_arid`` 0, has 1 to 16 beats and never crosses a
4 KB boundary. ``lbist_axi_arcache`` and ``lbist_axi_arprot`` carry the fields of
``IMAGE_CFG``, which is locked during a session.

In a stored-pattern session the block reads every memory word of the image exactly once,
in ascending address order, and no other address. It first reads the header (words 0 to
15). From the cycle after the header is accepted (section "Header check") it reads
words 16 to the last trailer word. Each burst starts at the first word not yet requested
and has as many beats as the smallest of 16, the words left before the next 4 KB
boundary, and the words left in the part being read (header, or the rest of the
image). So the header is one burst, or two when it crosses a 4 KB boundary, and the data
bursts follow at once while the accelerator is still being quiesced.

An address is offered only when fewer than 8 bursts are owed and the prefetch buffer has
room for its beats beside the words it holds and every beat owed (128 words in all). A
burst is owed from its address handshake until its last beat has been accepted. So at
most 8 bursts and 128 beats are owed at any time, and ``lbist_axi_rready``, which is high
in every cycle outside the bus reset, never holds a beat back.

The address handshake and the count of beats owed sit in a *drain stage* that
``rst_axi_n`` resets and ``rst_core_n`` does not. Once ``lbist_axi_arvalid`` has risen, it
stays high with ``lbist_axi_araddr``, ``lbist_axi_arlen``, ``lbist_axi_arcache`` and
``lbist_axi_arprot`` unchanged until the handshake, also across an abort and a core
reset. The count goes up by ``arlen`` + 1 on every address handshake and down by one on
every beat accepted, in every cycle, including the cycle of an abort and the cycles of a
core reset. ``IMAGE_STATUS.DRAIN`` is high while an address is offered or the count is
not 0, and for two cycles after (section "Image registers").

An abort, from any source, stops new bursts, but an address already offered stays until
its handshake (section "Abort of a stored-pattern session" gives the edges). AXI cannot
cancel a read, so the beats of every burst in flight are still accepted. A
beat that arrives after the session was aborted or ended, or while the core is in reset,
is accepted and dropped together with its response. A beat that arrives while no beat is
owed is accepted and ignored. The block counts beats itself and does not use
``axi_lbist_rlast`` or ``axi_lbist_rid``, but a slave must drive them as AXI4 requires.
``axi_lbist_rresp`` of 0 (OKAY) or 1 (EXOKAY) accepts the beat's word, and 2 (SLVERR)
or 3 (DECERR) is an image error (section "Image errors").

A stored-pattern start is refused while ``IMAGE_STATUS.DRAIN`` is high, so every beat
that a session receives belongs to its own reads. LBIST and MBIST starts do not wait
for the drain, so a memory that never answers holds back only stored-pattern sessions.

The words leave the prefetch buffer in address order. With a memory whose read latency
is at most 1,024 core cycles, counted from the address handshake to the first beat, and
that returns one beat per core cycle after it, no period of a session is skipped. A
slower memory costs skipped periods (section "Skipped periods") but changes no result.

Phases of a stored-pattern session
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stored-pattern session walks through HEADER, QUIESCE, HOLD, SWITCH, SEED and FILL
once. It then runs N + 1 passes (SHIFT) with a capture window (CAPTURE) between
consecutive passes, then CHECK, RESTORE and RELEASE, and returns to IDLE. QUIESCE, HOLD,
SWITCH, RESTORE and RELEASE are as in an LBIST session. SEED clears the response path as
there, but loads no seed.

HEADER begins on the edge after the start. The block checks the window, reads the header
and checks it (section "Header check"). When the header is accepted, the session enters
QUIESCE, ``IMAGE_STATUS.HEADER_OK`` is set, and the data bursts begin. The quiesce
request never rises before then, so a session whose header is refused never disturbs the
accelerator.

FILL begins after SEED and waits for the prefetch buffer. It ends when at least 113 of
the buffer's 128 words hold image words, or when the last word of the image (trailer
word T + 1) has been received. 113 is 128 less the longest burst that can be kept
waiting for room, so a buffer that has stopped issuing bursts for lack of room always
ends FILL. The first period of pass 0 begins on the edge on which FILL
ends, and ``STATUS.PHASE`` shows SHIFT from that edge.

The watchdog of section "Abort" also acts in HEADER and FILL, so a memory that never
answers ends the session there. During the passes it also restarts on every period that
is taken (section "Skipped periods"), so a slow memory that costs skipped periods does
not end the session, and one that stops answering does.

Header check
~~~~~~~~~~~~

Before it reads anything, the block refuses a window that runs past the top of the
address space, that is, ``IMAGE_BASE`` + ``IMAGE_SIZE`` above 2 to the power of
``AXI_ADDR_WIDTH`` (cause WINDOW). Otherwise it reads the 16 header words and checks
them. The first check in this order that fails names the cause:

=====  ========  ====================================================================
order  cause     the header is refused when
=====  ========  ====================================================================
1      IDENT     word 0 [31:0] is not 0x574B5350
2      VERSION   word 0 [47:32] is not 1
3      FORMAT    I is below 4, E is above 4, or a bit that the header table gives as
                 0 is set
4      SIZE      the image, 8 (16 + (N + 1) R + 2) bytes, is larger than ``IMAGE_SIZE``
5      SETTINGS  ``SINGLE_PULSE``, ``PE_FORCE_CAPTURE``, ``CAPTURE_ENABLE``,
                 ``MACRO_BOUND``, a static mask or a window entry (bits [23:0]) differs
                 from its locked register
=====  ========  ====================================================================

The bad address is ``IMAGE_BASE`` for WINDOW, IDENT and VERSION, the address of word 1
for SIZE, and the address of the lowest header word that breaks the rule for FORMAT and
SETTINGS. An error response on a header beat ends the check with cause SLVERR or DECERR
before the words are checked. A window entry of the header is compared with all 24 bits
of its register, a chain above 59 and LAST below FIRST included, since those are legal
entries that mask nothing.

Frame
~~~~~

The passes of a stored-pattern session follow the frame of section "Compressed session",
with N, L, I and E from the header, but without the SYNC phase, the start word and the
period grid:

=========  ===================================================================
pass       its frame, in order
=========  ===================================================================
0          2E mask periods, I init periods, L shift periods
1 to N-1   capture window, 2E mask periods, I init periods, L shift periods
N          capture window, 2E mask periods, L shift periods (no word taken)
=========  ===================================================================

A period is four core cycles, and the periods of a frame follow one another without a
gap. In a shift period that begins on edge Q, ``lbist_chain_scan_in`` changes on edge
Q + 1, scan-out is sampled on edge Q + 2 and the shift pulse falls on edge Q + 3, as in
section "Shift period". Mask and init periods have no pulse, and scan enable stays high
through them. ``STATUS.PHASE`` shows CAPTURE during a capture window and SHIFT in every
period. The capture window has the timing of section "Capture window" and is not padded
to whole periods. With the last shift pulse of a pass on edge P, the next frame's
first period begins on edge P + 2S (P + 2S - 1 in single-pulse mode), so a shift pulse
in it would fall where the first shift pulse of an LBIST session's next pass falls.

Every mask, init and shift period of passes 0 to N - 1, and every mask period of pass N,
takes the next channel word of the image in record order. The pattern number and the
check word are taken by the block itself and have no period. The shift periods of pass N
take no word, and the init and shift words of record N are never taken, so the periods of
a session take 2E (N + 1) + (I + L) N words, as in a compressed session. The words reach
the ring generator as in section "Decompressor" and the mask stream as in section "Mask
stream", so the stimulus of pass N is 0 and mask-stream entries apply only to the pass
whose frame carried them.

For example, the image of section "Worked example" at S = 8 with no skipped period
runs pass 0 in 10 periods. With the last shift pulse of pass 0 on edge P, pass 1's
first mask period begins on edge P + 16, its shift pulses fall on edges P + 43, P + 47,
P + 51 and P + 55, and pass 2's fall on edges P + 82, P + 86, P + 90 and P + 94.

Skipped periods
~~~~~~~~~~~~~~~

A mask, init or shift period that needs a word that the buffer does not yet hold is
skipped whole. It lasts four core cycles like any period, but the ring does not advance,
no mask-stream entry changes, no shift pulse falls, scan-out is not sampled, no tag
enters the response path and scan enable stays high. The next period then tries the
same word again. The first shift period of a pass is also skipped while the check of
its record is not done (section "Record check"), in pass N too. Capture windows and the
other shift periods of pass N are never skipped. A period that is not skipped is
*taken*. Every skipped period increments ``SKIP_PERIODS``.

Skipping is safe because only the launch and capture pulses carry timing, and a capture
window needs no word. No signature, history entry, fail entry, first fail or vote
depends on the skipped periods, and a session that skips gives exactly the results of
one that does not. ``lbist_chain_scan_in`` may take the next shift cycle's stimulus in a
skipped period, and it is still stable from two cycles before to two cycles after every
shift pulse. Which periods are skipped depends on when the beats arrive, so the count is
not predicted exactly. A memory within the read latency of section "AXI4 read master"
skips none.

Record check
~~~~~~~~~~~~

The block checks every record before the pass that uses its masks shifts. Record p is
good when its pattern number is p mod 65,536 and its check word equals the CRC-16 of its
pattern number and mask words (section "Image format"). A wrong pattern number is cause
NUMBER, and a wrong check word with the right number is cause CHECK. A record is checked
when its check word leaves the prefetch buffer, so record 0 can be found bad in any phase
from QUIESCE to FILL, and the abort then has the outcome of an abort in that phase. The
first shift period of pass p is taken only once
record p has been found good. Record 0 is checked too, although pass 0's unload is not
compacted.

A record that is not good aborts the session with the image class no later than the
edge on which the first shift period of its pass would begin. No shift pulse of that pass
falls and no tag of its unload exists. So the MISRs, the comparator, the fail FIFO, the
first-fail and vote registers, the snapshots and the history keep what the passes before
it left, and a corrupted mask word can neither let an unknown value into a MISR nor fence
a good cluster. The bad address is that of the memory word holding the pattern number
(``IMAGE_BASE`` + 8 (16 + p R)) for NUMBER, and of the memory word holding the check word
(``IMAGE_BASE`` + 8 (16 + p R + floor((2E + 1) / 4))) for CHECK.

Response path
~~~~~~~~~~~~~

The response path runs as in an LBIST session (sections "Response path" to "Result"):
pass 0's unload is not compacted, and from pass 1 on every shift cycle is compacted into
the MISRs and compared across the clusters, with the intervals snapshotted, voted and
written to the history, and failing clusters fenced. The tag's pattern is p - 1 in pass
p, as there. A chain is masked in a shift cycle when its static mask bit is set, when a
valid window entry covers it, or when a valid mask-stream entry of the current frame
covers it. The static masks and the window table thus stay in force on top of the
image's mask stream, so an unknown value that software has described stays masked under
an image that forgets it. ``PROGRESS`` counts as in an LBIST session.

Trailer and result
~~~~~~~~~~~~~~~~~~

After pass N the session enters CHECK, where the last interval is voted as in an LBIST
session. The block takes the rest of the image from the buffer (the init and shift words
of record N and the trailer) and compares the CRC-32 it has computed over words 0 to T
with trailer word T + 1. When they match and ``GOLDEN_ENABLE`` is set, the golden check of
section "Result" follows, with trailer word T's golden cluster and golden shared
signatures in place of ``GOLDEN_CLUSTER`` and ``GOLDEN_SHARED``. With ``GOLDEN_ENABLE``
clear the CRC is still checked and the golden check is skipped.

A CRC mismatch is cause CRC, with trailer word T + 1 as the bad address. The golden check
is then skipped, because the golden signatures can't be trusted. The results of the
cycle compares and interval votes stand, because every cluster received the same
stimulus. The session is not aborted:

=========================================  ======  ================  ==========  ===================
CRC and failures                           RESULT  ERROR             counter     FENCE gains
=========================================  ======  ================  ==========  ===================
match, nothing failed                      pass
match, a cluster or the shared signature   fail    SIGNATURE         COUNT_FAIL  the failed clusters
failed (golden check included)
mismatch, no cluster failed                fail    IMAGE             COUNT_FAIL
mismatch, a cluster failed                 fail    IMAGE, SIGNATURE  COUNT_FAIL  the failed clusters
=========================================  ======  ================  ==========  ===================

With a CRC mismatch a cluster fails by a cycle compare or an interval vote only, and the
shared signature is not checked.

Image errors
~~~~~~~~~~~~

An image error is one of the causes below. The first one of a session sets
``IMAGE_STATUS.CAUSE`` and the bad address from the cycle after it is found, and later
ones change nothing. Once a session has been aborted, from any source, or has ended, no
beat or check changes anything. A bus reset or an image error found after CHECK, which
includes one whose edge A_s (section "Abort") would come after the edge on which CHECK
ends, changes nothing and records no cause.

=====  =========  ============================================  ===============================
code   cause      found when                                    bad address
=====  =========  ============================================  ===============================
0      none
1      WINDOW     the window runs past the top of the           ``IMAGE_BASE``
                  address space (HEADER)
2      IDENT      header check                                  ``IMAGE_BASE``
3      VERSION    header check                                  ``IMAGE_BASE``
4      FORMAT     header check                                  the lowest failing header word
5      SIZE       header check                                  header word 1
6      SETTINGS   header check                                  the lowest failing header word
7      SLVERR     a beat has ``axi_lbist_rresp`` 2              the beat's word
8      DECERR     a beat has ``axi_lbist_rresp`` 3              the beat's word
9      NUMBER     record check, wrong pattern number            the record's first word
10     CHECK      record check, wrong check word                the word holding the check word
11     CRC        trailer CRC mismatch (CHECK)                  trailer word T + 1
12     BUS_RESET  the bus reset is asserted (section            0
                  "Resets of a stored-pattern session")
=====  =========  ============================================  ===============================

The outcome depends on where the error is found:

* In HEADER (causes 1 to 8 and 12), the session goes from HEADER straight to IDLE.
  Nothing has been switched: the quiesce request never rises and no partition-facing
  output changes. The result is aborted, ``ERROR.IMAGE`` and ``ERROR.ABORT`` are set,
  ``COUNT_ABORT`` is incremented and ``IRQ_STATUS.DONE`` is set. ``FENCE`` and the
  registers that SEED clears keep their values.
* From QUIESCE to CHECK, an error response, a bad record or a bus reset aborts the
  session through the abort path of section "Abort". The result is aborted,
  ``ERROR.IMAGE`` and ``ERROR.ABORT`` are set, ``COUNT_ABORT`` is incremented, and
  cluster failures seen before are fenced.
* A CRC mismatch completes the session with result fail (section "Trailer and result").

A bus reset is found in the first cycle in which ``IMAGE_STATUS.BUS_RESET`` reads 1,
which begins at edge F + 1 or F + 2 (section "Resets"). Cause BUS_RESET is set from the
next edge, and the sequencer takes the abort one edge after that, on edge A_s of section
"Abort", at most four edges after F.

The functional-safe state is reached within the bound of section "Abort", counted from
the edge that accepts a beat with an error response, the edge on which a bad record is
taken as an abort (section "Record check"), or the first rising edge of ``clk_core``
after ``rst_axi_n`` falls. ``ERROR.IMAGE`` drives ``lbist_soc_alarm[5]``, and
``lbist_soc_irq`` is high while it is set and ``IRQ_ENABLE.IMAGE`` is set.

Abort of a stored-pattern session
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every abort source of section "Abort" acts in a stored-pattern session, and the image
errors above add their own. An abort taken in HEADER ends the session at once, because
nothing has been switched: ``BUSY`` falls and the result is posted within 4 core cycles
of the abort, with result aborted, ``ERROR.ABORT`` and the class of the cause, and
``COUNT_ABORT`` incremented. In QUIESCE and HOLD the steps are undone as in an LBIST
session. From SWITCH on, FILL included, the session goes through RESTORE. A skipped
period has no pulse pending, so an abort while periods are being skipped goes to RESTORE
as from a mask or init period, and in a capture window whose launch pulse has been
committed the capture pulse follows first. An abort in RESTORE or RELEASE changes
nothing. The functional-safe state is reached within the bound of section "Abort" in
every phase, and it does not depend on the memory.

An abort stops new bursts. Let A be the abort edge as defined in section "Abort". No
address rises on ``lbist_axi_arvalid`` after edge A + 4. An address that was offered by
then stays offered with the same payload until its handshake, however long
``axi_lbist_arready`` stays low, and a handshake in the abort cycle makes its burst owed
like any other (design review P-05). The beats of every owed burst are accepted and
dropped. ``IMAGE_STATUS.DRAIN`` reads 0 from the second edge after the one that accepts
the last of them, and a stored-pattern start is accepted from the cycle that begins
there. Restore does not wait for the drain.

Resets of a stored-pattern session
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A core reset alone ends a stored-pattern session without a result, as it ends an LBIST
session (section "Resets"), and the image registers, ``IMAGE_STATUS.CAUSE``,
``HEADER_OK``, the bad address and ``SKIP_PERIODS`` return to 0. The drain stage is not
reset: an address already offered stays offered until its handshake, and the beats owed
are accepted and dropped, in reset and after it. ``IMAGE_STATUS.DRAIN`` stays high until
the last of them has been accepted. Until then a stored-pattern start is refused, and
LBIST and MBIST starts are accepted. For example (design review P-01), a core reset in
SHIFT with a memory latency of 1,024 cycles leaves 64 to 128 beats owed. They are
dropped, and the header read of the next stored-pattern session, which can start only
after ``DRAIN`` falls, receives its own beats only.

A bus reset alone resets the drain stage. While ``rst_axi_n`` is low and until the drain
stage leaves reset, ``lbist_axi_arvalid`` and ``lbist_axi_rready`` are low, so no
transfer is accepted on either channel. ``IMAGE_STATUS.BUS_RESET`` follows two edges
later (section "Resets"). The count of beats owed returns to 0, since the interconnect
is reset too and owes nothing. An address that was offered is withdrawn, which is legal
only because the interconnect is in reset with it. A stored-pattern session whose phase
on the bus reset's abort edge A_s (section "Abort") is any phase from HEADER to CHECK is
aborted with cause BUS_RESET (section "Image errors"). An LBIST or MBIST session, the
registers and the rest of the block are not affected, and a stored-pattern start is
refused while ``BUS_RESET`` is high.

Requests that meet
~~~~~~~~~~~~~~~~~~

These outcomes complete the rules above where two requests meet on one register, phase
or resource.

* A configuration write and a stored-pattern start follow section "Locking". A write to
  a locked register (``IMAGE_BASE_LO`` for example) served in the cycle that a scheduler
  start is accepted fails, and the session reads the image at the old base. An APB
  write served in the same cycle as a TAP access that starts a session is served first,
  so the start sees the new value, and a TAP write that meets an APB start is served in
  the next cycle and fails. A write served in the cycle before the start is seen by the
  start rules (``IMAGE_SIZE`` for example) and by the session.
* A write to ``MBIST_SCHED`` or ``STORED_SCHED`` served in the cycle of a scheduler
  attempt takes effect after it: the attempt's type comes from the old values and the
  old slot, and the next attempt belongs to slot 1.
* An abort and a stored-pattern start in the same cycle: the abort wins and nothing
  starts, as for every session type.
* An abort taken on the edge on which the header would be accepted wins. The session
  ends from HEADER, ``HEADER_OK`` stays clear and no data burst is issued.
* Two image errors found on the same edge record the one with the lower code. An image
  error found on the edge that takes another abort is recorded and sets ``ERROR.IMAGE``
  beside the other classes.
* A session whose trailer CRC has already mismatched and that is then aborted in CHECK
  has result aborted and sets ``ERROR.IMAGE`` beside ``ERROR.ABORT``, because
  ``ERROR.IMAGE`` is posted at the end of every session whose ``IMAGE_STATUS.CAUSE`` was
  set.
* An LBIST or MBIST session may start and run while beats are still owed. The drain
  stage drops them meanwhile, and nothing of that session depends on them.
* A stored-pattern start that is accepted after ``rst_axi_n`` falls but before
  ``IMAGE_STATUS.BUS_RESET`` reads 1 is aborted from HEADER with cause BUS_RESET, as is
  every stored-pattern session that a bus reset meets. A bus reset and a core reset that
  overlap reset both parts, each as it does alone.

Stored-pattern sessions in the hybrid build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The session type selects the word source: a stored-pattern session takes its words
from the prefetch buffer and ignores ``tester_lbist_chan``, and a compressed session
takes them from the tester channels. ``lbist_tester_chan`` stays 0 and
``lbist_tester_strobe`` stays low for the whole of a stored-pattern session. A
stored-pattern start is refused while ``COMP_CFG.ISO_OFF`` is set, and
``COMP_CFG.COMPRESSED`` has no effect on it. A TAP register write to ``CTRL`` with
``STORED_START`` set starts a stored-pattern session under the rules of section
"Starting a stored-pattern session", and one that is refused completes with status
ERROR. The STATUS TDR shows ``ERROR.IMAGE`` and ``STATUS.STORED_ALLOWED``. A compressed
session before or after a stored-pattern session runs as in section "Compressed
session", with the frame of ``COMP_CFG``.

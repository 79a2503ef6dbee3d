Mudskipper-PMU interface specification
======================================

This document specifies what is seen at the ports and registers of
``msk_pmu``. It is written to be verified from. The arithmetic of each unit is
given in the unit chapters (*Power estimator*, *Thermal manager*, *Capping
loop*, *Budget allocator* and *Operating-point sequencer*), the rules of the
idle-state unit, which is not built yet, in *Idle states*, and the register
map is at the end of this document.

Builds
------

The block is one module, ``msk_pmu``, with three parameters. The two shipped
builds are parameter sets of that module.

=================  ===========  ===========
Parameter          Large build  Small build
=================  ===========  ===========
``NUM_CORES``      64           16
``NUM_RAILS``      8            2
``NUM_EVENTS``     16           8
=================  ===========  ===========

Core ``c`` sits on rail ``c / 8`` in both builds. Other parameter sets must
keep eight cores on each of one to eight rails, and elaboration stops on any
other size. Each core has 16 operating
levels (0 is the slowest). There is one clock, ``clk``, specified at 450 MHz.

Number formats
--------------

All formats are unsigned fixed point unless marked signed. They are defined
once, in ``msk_pkg``, and every register field, interface signal and test uses
them.

==========================  =====  =====================================================
Quantity                    Bits   Meaning of one code
==========================  =====  =====================================================
Activity sample             4      core clocks in one PMU cycle in which the event fired
Window count                12     sum of 256 activity samples (cannot saturate)
Event coefficient           16     2^-16 W per event per PMU cycle at Vref (UQ0.16)
Activity term               24     2^-16 W at Vref
Core power, leakage         24     2^-16 W (saturating)
Core current                24     2^-16 A (saturating)
Rail power                  27     2^-16 W
Rail current                27     2^-16 A
Package power, budget       30     2^-16 W
Rail budget                 30     2^-16 W
Core and thermal budget     24     2^-16 W
Regulator voltage code      8      5 mV, V = code x 5 mV
Rail voltage                16     25 uV, one regulator code is 200 rail codes
Vref                        --     32768 rail codes (0.8192 V)
Scale (V/Vref)^2            16     UQ2.14
Reciprocal voltage          23     2^-20 per volt (UQ3.20)
Leakage grid entry          16     2^-12 W
Retention fraction          8      1/256
Temperature                 10     0.25 C, code 0 is -40 C
Level frequency             16     core clocks per PMU cycle, UQ4.12
Level frequency reciprocal  16     UQ1.15
Clock-generator code        8      opaque to the block, from the op-point table
Droop code                  4      0 no droop, 15 deepest
Timer                       16     clk cycles
Slew step                   12     rail codes per cycle, UQ4.8
PI gain                     16     UQ8.8
Energy counter              64     2^-16 W x 1 cycle (carried fraction below)
==========================  =====  =====================================================

Ports
-----

Every input except ``ext_hot_async`` is synchronous to ``clk``. Flat vectors
are indexed core-major: core ``c``'s field of width ``W`` is bits
``[c*W +: W]``, and the activity sample of core ``c``, event ``e`` is
``core_activity[(c*NUM_EVENTS + e)*4 +: 4]``.

===================  ====  ==========================  ================================================
Port                 Dir   Width                       Description
===================  ====  ==========================  ================================================
``clk``              in    1                           clock
``rst_n``            in    1                           synchronous reset, active low
``warm_rst``         in    1                           high with ``rst_n`` low for a reset of the block alone
``paddr``            in    16                          APB4 byte address
``psel``             in    1                           APB4 select
``penable``          in    1                           APB4 enable
``pwrite``           in    1                           APB4 write
``pwdata``           in    32                          APB4 write data
``pstrb``            in    4                           APB4 write strobes
``pprot``            in    3                           APB4 protection (see register map)
``prdata``           out   32                          APB4 read data
``pready``           out   1                           APB4 ready
``pslverr``          out   1                           APB4 error
``irq``              out   1                           OR of enabled interrupt status
``core_activity``    in    NUM_CORES x NUM_EVENTS x 4  per-cycle event counts
``droop_code``       in    NUM_CORES x 4               droop-sensor codes
``temp_code``        in    NUM_CORES x 10              temperature samples
``temp_valid``       in    NUM_CORES                   sample strobe per core
``clk_stretch``      out   NUM_CORES                   clock-stretch request
``issue_throttle``   out   NUM_CORES                   issue-throttle request
``clkgen_code``      out   NUM_CORES x 8               clock-generator code
``clkgen_req``       out   NUM_CORES                   clock-generator request
``clkgen_ack``       in    NUM_CORES                   clock-generator acknowledge (relock done)
``idle_req``         in    NUM_CORES                   core asks to idle
``wake_event``       in    NUM_CORES                   wake request for an idle core
``core_clk_en``      out   NUM_CORES                   core clock enable
``core_iso``         out   NUM_CORES                   isolation enable
``ret_save``         out   NUM_CORES                   retention save request
``ret_save_ack``     in    NUM_CORES                   retention save acknowledge
``ret_restore``      out   NUM_CORES                   retention restore request
``ret_restore_ack``  in    NUM_CORES                   retention restore acknowledge
``pwr_sw_on``        out   NUM_CORES                   power switch on
``pwr_good``         in    NUM_CORES                   power-good acknowledge
``vreg_code``        out   NUM_RAILS x 8               regulator voltage code
``vreg_req``         out   NUM_RAILS                   regulator request
``vreg_ack``         in    NUM_RAILS                   regulator acknowledge (command taken)
``ext_hot_async``    in    1                           external hot, asynchronous
``crit_shutdown``    out   1                           critical shutdown, latched until a power-on reset
===================  ====  ==========================  ================================================

Reset
-----

``rst_n`` is synchronous and active low, and it must be synchronized to
``clk`` outside the block. While it is low, no port completes a transfer:
``pready`` is low, every request output is low and every acknowledge input is
ignored. Every reset leaves ``ret_save``, ``ret_restore`` and
``clk_stretch`` low and the control loop disabled, and returns every
register to its reset value, those of the ramp limiter included, with the
one exception of ``IRQ_STATUS.CRITICAL`` below. The ramp limiter's reset values are its slowest safe settings
(one ramp per rail, the longest hold, a step table rising to the largest
step and a refill of 1),
and every reset empties its token buckets. A power-on reset (``warm_rst`` low) leaves a powered core running
(``core_clk_en`` and ``pwr_sw_on`` high, ``core_iso`` low). A reset of the
block alone (``warm_rst`` high) changes none of ``core_clk_en``,
``pwr_sw_on`` and ``core_iso``, so a clock-gated core keeps its clock off and
a core in the middle of its entry stays isolated. Such a reset also keeps
each core's idle state, wake hold, remembered wake, armed idle request,
charged level and fault, and each core's ``issue_throttle`` and droop cap. The rules for
both kinds are given below.

A critical shutdown is cleared only by a power-on reset, because the die
temperature outlasts a reset of the block alone. ``crit_shutdown`` is low in
every cycle of a power-on reset. A reset of the block alone keeps it:
``crit_shutdown`` stays high in every cycle of such a reset and after it, no
wake starts and no gated core's switch closes while it is high, the first
cycle after the reset included, and every thermal cap is 0. The reset loads
``IRQ_STATUS.CRITICAL`` with ``crit_shutdown``, so that software can see the
kept shutdown, and ``status.critical_set`` does not pulse again for it.
``IRQ_ENABLE`` resets to 0 as always, so ``irq`` rises only once software
enables the bit. ``THERM_CRIT`` returns to 0x3FF, which the kept shutdown
does not depend on. After a power-on reset only a sample of code 0x3FF
raises a critical shutdown until software writes ``THERM_CRIT``, so write it
before any other register if the die can still be above its critical limit
when the power-on reset ends.

After reset every handshake channel waits until its acknowledge input has been
seen low before it raises its first request. A regulator or clock-generator
channel waits until its acknowledge has been low for a full handshake
timeout (the restart guard of the chapter *Operating-point sequencer*). An
APB access may start in the first cycle after reset and completes normally.

The block is one reset domain. The regulators and clock generators are not
reset with it and keep their state. After reset the block therefore assumes
the worst case: every rail's voltage floor is regulator code 0 and every
core's frequency ceiling is level 15 until the initialization sequence of the
first enable has run (see the chapter *Operating-point sequencer*).

A reset of the block alone must not close a power switch or enable a core
clock, because cores that close their switches or start their clocks together
pull down the shared rail. The block cannot tell such a reset from a power-on
reset at ``rst_n`` alone, so the reset controller drives ``warm_rst`` high in
every cycle of a reset of the block alone and low in a power-on reset. The
first cycle of a power-on reset must have ``warm_rst`` low. The rules are:

* With ``warm_rst`` high, every core keeps ``pwr_sw_on``, ``core_iso`` and
  ``core_clk_en`` as they were before the reset and keeps its idle state. A
  core caught in the middle of its entry or its wake completes it after reset,
  with the retention handshake that was cut run again, and a gated core stays
  gated until a wake event brings it back through a ramp grant. A throttled
  core stays throttled and a core under a droop cap keeps the cap, and both
  are released after reset through ramp grants, throttle first and then one
  cap level per grant.
  Every slot of the ramp limiter is held busy for 65,535 cycles after such a
  reset, because a wake granted just before it may still draw inrush current.
* With ``warm_rst`` low, ``pwr_sw_on`` and ``core_clk_en`` of each core follow
  its ``pwr_good`` input and ``core_iso`` follows its inverse, so a powered core
  runs and an unpowered core stays gated and isolated. ``issue_throttle`` is
  low, every droop cap is 15 and every slot of the ramp limiter is free. After reset such a core
  is woken through the ramp-limited wake sequence, and ``idle.state`` of such
  a core reads ``IDLE_POWER_GATED`` from the first cycle after reset.

In both kinds ``ret_save``, ``ret_restore`` and every ramp request are low
during reset. The idle-state unit (``msk_idle_states``) applies these rules,
and the chapter *Idle states* gives them cycle by cycle. The chapters *Droop
response* and *Ramp limiter* give the throttle and the limiter's state after
reset.

Handshakes
----------

The regulator and clock-generator channels are four-phase. The block raises
``req`` with a stable code, the device raises ``ack``, the block drops ``req``
and the device drops ``ack``. The code is held from the rise of ``req`` until
``ack`` is seen high. An acknowledge counts only while its own request is high
and after the acknowledge was seen low. An acknowledge that rises while no
request is outstanding is a stray acknowledge and sets the channel's fault.
Timeouts and fault handling are specified in the chapter *Operating-point sequencer*.

A request can drop before its acknowledge, because a timeout or a reset of
the block ends it. The device may then abandon the request, or it may finish
it by taking the code and raising ``ack`` as usual. A regulator or clock
generator whose request a reset of the block cuts short must take the cut
code, if at all, in a cycle in which it raises ``ack``, and no later than
the last cycle of one handshake timeout counted from the first cycle of the
reset. The timeout is that of the configuration in force after the reset,
``0x1000`` cycles until software writes ``SEQ_VREG_TIMEOUT`` or
``SEQ_CLK_TIMEOUT``. Such an acknowledge is waited out by the restart guard
and sets no fault unless it stays high for a full timeout. A device that may
take longer must abandon the cut request instead.

Activity window and estimate timing
-----------------------------------

A free-running 8-bit window counter runs from reset. The cycle in which it
reads 255 is the closing cycle of the window. Each window count is the sum of
the 256 activity samples presented in the cycles of the window, the closing
cycle included. On the edge at the end of the closing cycle every count is
copied into the snapshot and the counters restart.

The estimate of a window is committed to every consumer at once, with a
one-cycle ``window_done`` strobe, no later than 160 cycles after the closing
cycle in both builds. The estimation tables used for it are those of the bank
that is active in the cycle after the closing edge (see *Estimation tables*
below).

Internal interfaces
-------------------

Units are connected through SystemVerilog interfaces with modports. They are
listed here because the unit chapters refer to them.

=====================  ==========================  ==============================================
Interface              Producer                    Contents
=====================  ==========================  ==============================================
``msk_est_if``         estimator                   ``window_close``, ``window_done``, committed result bank
``msk_budget_if``      capping loop, allocator     capping result, floored, saturated and moves flags, priced sums, predictor deltas and the deltas in use
``msk_target_if``      allocator                   target level, budget and binding limit per core
``msk_cap_if``         thermal, droop, idle        a level cap per core (15 when inactive)
``msk_opstate_if``     sequencer                   level, ceiling, committed target, rail set point, floor, voltage in force, faults
``msk_ramp_if``        sequencer, idle, droop      ramp request with from and to level and full step, grant qualified by the request, withdrawal
``msk_railstate_if``   rail model                  modelled voltage, predicted droop and margin, apply pending
``msk_droop_if``       droop response              stretch, throttle, hold, active and escalations per core
``msk_rampstat_if``    ramp limiter                waiting per core, waiting, longest wait, slots and tokens per rail
``msk_telread_if``     register block, telemetry   read start and word address, read data with its valid
``msk_temp_if``        thermal manager             filtered temperature, trip, external hot, critical
``msk_idle_if``        idle-state unit             idle state, powered and waking per core
``msk_cfg_if``         register block              configuration and active table bank
``msk_status_if``      every unit                  events and faults for status registers
=====================  ==========================  ==============================================

``msk_telread_if`` carries requests from the register block to the telemetry
unit and data back, so both are named in its row.

Register map
------------

The register block is an APB4 slave with 16-bit byte addresses and 32-bit
registers on word-aligned addresses. It holds the configuration of every unit,
the double-buffered estimation tables, the sticky status with its interrupt
enables, and read access to the results of every unit. The C header
``rtl/include/msk_pmu_regs.h`` and the tables below are generated from one
description, ``rtl/regs/msk_regmap.py``, so you should change a register there
and regenerate both.

Access types
~~~~~~~~~~~~

======  ==================================================================
Access  Meaning
======  ==================================================================
RW      read and write
RO      read only, writes to the field are ignored
RWL     read and write until the loop is first enabled, then locked
W1C     read, a write of 1 clears the bit, a write of 0 has no effect
WO      a write of 1 acts once, reads return 0
======  ==================================================================

PSTRB applies to every writable field. A byte lane whose strobe is 0 is left
as it is, and a write with every strobe at 0 completes without a change.
Reserved bits read 0 and ignore writes. In the small build, bits that stand
for a rail or core that does not exist read 0 and ignore writes, and array
entries past the build's count are unmapped. Reset values of RO fields that
follow a unit's signal are the values read while that signal is 0, except
``CORE_DROOP.CAP``, which reads 15 because every droop cap is 15 after a
power-on reset.

Transfers
~~~~~~~~~

Every register outside the observation spaces completes with no wait state.
Its read data is the register's value in the setup cycle, and a write takes
effect on the clock edge that completes the transfer, so the next transfer
already sees it. Reads of the per-core and per-rail observation spaces take
exactly 2 wait states: PREADY is high in the third access cycle. Their data is
sampled in the first access cycle.

Reads of the telemetry counters (0x6010 to 0x7FFF) are answered by the
telemetry unit. The register block sends ``start`` with the word address on
``msk_telread_if`` in the first access cycle and completes the transfer in the
cycle after ``valid``, so a unit latency of L cycles gives L + 1 wait states,
at most 5. Only mapped words are sent, and every other word of that range ends
in PSLVERR like any unmapped address.

A transfer ends in PSLVERR, with no wait state and with no change to any
register other than ``IRQ_STATUS.LOOP_REFUSED``, in these cases:

- the address is not word aligned (PADDR[1:0] is not 0);
- the address is unmapped;
- a write has PPROT[0] = 0 (unprivileged);
- a write goes to a register with no writable field, such as ``ID`` or any
  observation register;
- a write goes to ``OP_POINT`` after the loop has started, or changes
  ``CTRL.INIT_LEVEL`` after the loop has started (a byte lane 1 write of
  the value already held is accepted);
- a write to ``CTRL`` with PSTRB[0] = 1 sets ``POLICY`` to 6 or 7;
- a write to ``CTRL`` with PSTRB[0] = 1 sets ``LOOP_EN`` while
  ``STATUS.OP_TABLE_OK`` is 0.

Reads are allowed at any PPROT. PREADY is low while ``rst_n`` is low. A
transfer that is under way when reset is asserted is dropped and its write
has no effect. The master may start a transfer in the first cycle after reset,
and a transfer whose access phase is the first cycle after reset is treated as
if that cycle were its setup phase.

Loop enable and locking
~~~~~~~~~~~~~~~~~~~~~~~

``STATUS.LOOP_STARTED`` (``cfg.loop_started``) is set by the first accepted
write that sets ``CTRL.LOOP_EN`` and stays set until reset. Clearing
``LOOP_EN`` stops the capping loop but leaves ``LOOP_STARTED`` set. From then
on the op-point table and ``CTRL.INIT_LEVEL`` are locked. A write that sets
``LOOP_EN`` and changes ``INIT_LEVEL`` in one transfer is accepted with the
new level.

The op-point table resets invalid, and the loop can only be enabled once
the table is valid. The table is valid when both fields of every level have
been written since reset and it is monotonic. A field counts as written after
any accepted write to its ``OP_POINT`` word with its byte lane strobed
(PSTRB[0] for ``CLK_CODE``, PSTRB[1] for ``VMIN``), whatever the value, so you
can write a level in one transfer or in two. The table is monotonic when, for
every level l from 1 to 15, ``CLK_CODE[l] >= CLK_CODE[l-1]`` and
``VMIN[l] >= VMIN[l-1]``. Equal codes on adjacent levels are allowed.
``STATUS.OP_TABLE_OK`` shows validity for the table as it stands, and it
reads 0 after every reset.

A write to ``CTRL`` with PSTRB[0] = 1 and ``LOOP_EN`` = 1 while
``OP_TABLE_OK`` is 0 is refused. It ends in PSLVERR, leaves every field of
``CTRL`` unchanged and the loop disabled and not started, and sets the sticky
bit ``IRQ_STATUS.LOOP_REFUSED``, which raises ``irq`` when
``IRQ_ENABLE.LOOP_REFUSED`` is set. Only a privileged, word-aligned write sets
the bit, and it sets it whether or not the write was also refused for another
reason. The bus error tells the master at once, and the status bit leaves a
record for software that does not see bus errors. Because the table is
locked from the first accepted enable, ``OP_TABLE_OK`` stays 1 until reset
once the loop has started, so later enables are never refused for the table.

An ``OP_POINT`` write and an enabling write are always separate transfers. The
validity check follows the table on the edge that completes an ``OP_POINT``
write, so an enabling write in the very next transfer is checked against the
table that includes it. ``cfg.loop_en`` is still the value of ``LOOP_EN``,
which can only be 1 while the table is valid.

``POLICY`` takes the values 0 to 5 of ``policy_e``. A write of 6 or 7 ends in
PSLVERR and leaves ``CTRL`` unchanged.

Estimation tables
~~~~~~~~~~~~~~~~~

The event coefficients, the per-level frequency table, the retention fraction
and the leakage grid are held in two banks. The estimator and the allocator
always see the active bank (``TABLE_CTRL.ACTIVE_BANK``), and software writes
and reads the other one, the shadow bank. After reset bank 0 is active and
both banks hold the reset values.

To load new tables, you write the shadow bank and then write 1 to
``TABLE_CTRL.SWAP``. ``SWAP_PENDING`` is set from the next cycle. On the
closing edge of the next window (the edge that ends a cycle with
``est.window_close`` high) a pending swap flips ``ACTIVE_BANK`` and clears
``SWAP_PENDING``. The flipped bank is on ``cfg`` from the cycle after that
edge, which is the bank the estimator uses for the window that just closed.
The frequency sum of that window is the exception, because it took the level
frequencies of the bank active in each of its cycles (see the chapter *Power
estimator*). A second swap request while one is pending has no further effect.

Note that the swap exchanges the banks and copies nothing. After a swap the
shadow bank holds the tables that were active before it, so you must write
every entry you want changed again before the next swap.

Status and interrupts
~~~~~~~~~~~~~~~~~~~~~

The trip, critical, external-hot, floored, rail-model overflow, droop and
loop-refused bits are sticky. A bit is set on the edge that ends any cycle in
which its source is high (a one-cycle pulse for ``trip_set``,
``critical_set``, ``ext_hot_set``, ``rm_overflow_set`` and ``droop_set``,
every cycle of a floored level for ``pkg_floored``, ``rail_floored`` and
``thermal_floored``, and the completing cycle of a refused enable for
``LOOP_REFUSED``), and is cleared only by a write of 1 or by reset (a reset of the block
alone loads ``CRITICAL`` instead, see `Reset`_). The summary bits of
``IRQ_STATUS`` marked RO are the OR of their detail registers and are cleared
through those registers.

The regulator and clock-generator fault bits are not held in the register
block. They read the sequencer's own flags (``status.vreg_timeout``,
``status.vreg_stray``, ``status.clk_timeout``, ``status.clk_stray``). A write
of 1 to either fault bit of a channel drives that channel's
``cfg.vreg_fault_clr`` or ``cfg.clk_fault_clr`` high for the one cycle in
which the write completes. The sequencer then clears both flags of the
channel and sends the channel's last request again, whichever fault was set.

``IDLE_FAULT`` works the same way. It reads the idle-state unit's
``status.idle_fault``, and a write of 1 to bit i of word w drives
``cfg.idle_fault_clr[32w + i]`` high for the cycle in which the write
completes. The unit then clears the fault of that core.

``irq`` is registered. It is high in cycle t+1 when any bit of ``IRQ_STATUS``
is set together with its ``IRQ_ENABLE`` bit in cycle t, and it is low during
and right after reset.

Software and hardware on one register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases below have one defined outcome each. "Same cycle" means that the
APB transfer completes on the same clock edge as the hardware event.

============================================  ==================================================================
Case                                          Outcome
============================================  ==================================================================
W1C write and a hardware set, same cycle      the set wins and the bit stays 1
Fault W1C write and a new fault, same cycle   the sequencer keeps the fault, the bit reads 1 afterwards
Shadow-bank write and a swap, same cycle      the write lands in the new shadow bank (the bank active until the swap)
SWAP write in the closing cycle               the swap is applied at that close, ``SWAP_PENDING`` never reads 1
SWAP write in the cycle after the close       the swap waits for the next close
Read of ``TABLE_CTRL`` in a swap cycle        returns the state of the setup cycle, before the swap
Configuration write and its use, same cycle   a unit that samples the field on that edge gets the old value,
                                              because the write takes effect on the completing edge
``OP_POINT`` write and the first enable       cannot meet, because transfers are serial: an ``OP_POINT`` write
                                              completed before the enabling write is accepted and counted in
                                              ``OP_TABLE_OK`` for that write, and one after it ends in PSLVERR
Observation read during a ``window_done``     returns the value of the first access cycle, old or new bank whole
``IDLE_FAULT`` write and a new fault           the idle-state unit keeps the new fault, the bit reads 1 afterwards
``RM_CTRL.APPLY`` write                       ``cfg.rm_apply`` is high in the completing cycle only, and
                                              ``APPLY_PENDING`` reads 1 until the copy at the next frame start
Coefficient write while an apply is pending   the write lands in the shadow set and is copied with it if it
                                              completes before the copy
``TEL_CTRL.SNAPSHOT`` write and a window      ``cfg.tel_snapshot`` is high in the completing cycle, and the
commit, same cycle                            snapshot holds the counters after that edge, so the window's
                                              increment is in it
Telemetry read before the first snapshot      returns 0 in every word
Telemetry read and a snapshot                 cannot meet, because transfers are serial: a read completed after
                                              the ``SNAPSHOT`` write returns the new snapshot
============================================  ==================================================================

Identification and control
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. regmap-begin: identification-and-control

==========  ================  =======  ============  ======  =======  =================================================================
Offset      Register          Bits     Field         Access  Reset    Meaning
==========  ================  =======  ============  ======  =======  =================================================================
``0x0000``  ``ID``            [15:0]   VERSION       RO      0x100    register map version 1.0
``0x0000``  ``ID``            [31:16]  MAGIC         RO      0x4D53   block identifier
``0x0004``  ``BUILD``         [7:0]    CORES         RO      64 / 16  NUM_CORES
``0x0004``  ``BUILD``         [15:8]   RAILS         RO      8 / 2    NUM_RAILS
``0x0004``  ``BUILD``         [23:16]  EVENTS        RO      16 / 8   NUM_EVENTS
``0x0004``  ``BUILD``         [31:24]  LEVELS        RO      16       operating levels per core
``0x0008``  ``CTRL``          [0]      LOOP_EN       RW      0        capping loop enable, refused while OP_TABLE_OK is 0 (cfg.loop_en)
``0x0008``  ``CTRL``          [6:4]    POLICY        RW      0        allocation policy, policy_e, 6 and 7 are refused (cfg.policy)
``0x0008``  ``CTRL``          [11:8]   INIT_LEVEL    RWL     0        level set on every core by the first enable
``0x000C``  ``STATUS``        [0]      LOOP_STARTED  RO      0        1 from the first write that sets LOOP_EN until reset
``0x000C``  ``STATUS``        [1]      INIT_DONE     RO      0        sequencer initialization done (opstate.init_done)
``0x000C``  ``STATUS``        [2]      OP_TABLE_OK   RO      0        every op-point level written since reset and the table monotonic
``0x0010``  ``TABLE_CTRL``    [0]      SWAP          WO      0        1 requests a bank swap at the next window close
``0x0010``  ``TABLE_CTRL``    [8]      SWAP_PENDING  RO      0        swap requested and not yet applied
``0x0010``  ``TABLE_CTRL``    [9]      ACTIVE_BANK   RO      0        bank in use by the estimator and allocator
``0x0014``  ``WINDOW_COUNT``  [31:0]   COUNT         RO      0        window closes since reset, wraps
``0x0018``  ``PERIOD_COUNT``  [31:0]   COUNT         RO      0        control periods since reset, wraps
``0x001C``  ``PKG_POWER``     [29:0]   POWER         RO      0        committed package power, 2^-16 W
``0x0020``  ``PKG_GRANT``     [29:0]   GRANT         RO      0        package grant of the capping loop, 2^-16 W
==========  ================  =======  ============  ======  =======  =================================================================

.. regmap-end

The ``ID`` word reads 0x4D530100. ``WINDOW_COUNT`` counts cycles with
``est.window_close`` high and ``PERIOD_COUNT`` counts cycles with
``status.period_tick`` high.

Interrupts and status
~~~~~~~~~~~~~~~~~~~~~

.. regmap-begin: interrupts-and-status

==================  ====================  ======  =============  ======  =====  ========================================================================================================
Offset              Register              Bits    Field          Access  Reset  Meaning
==================  ====================  ======  =============  ======  =====  ========================================================================================================
``0x0040``          ``IRQ_STATUS``        [0]     TRIP           RO      0      a TRIP bit is set
``0x0040``          ``IRQ_STATUS``        [1]     CRITICAL       W1C     0      critical temperature seen (status.critical_set), loaded from crit_shutdown by a reset of the block alone
``0x0040``          ``IRQ_STATUS``        [2]     EXT_HOT        W1C     0      external hot seen (status.ext_hot_set)
``0x0040``          ``IRQ_STATUS``        [3]     PKG_FLOORED    W1C     0      package scope floored (budget.pkg_floored)
``0x0040``          ``IRQ_STATUS``        [4]     RAIL_FLOORED   RO      0      a RAIL_FLOORED bit is set
``0x0040``          ``IRQ_STATUS``        [5]     THERM_FLOORED  RO      0      a THERM_FLOORED bit is set
``0x0040``          ``IRQ_STATUS``        [6]     VREG_TIMEOUT   RO      0      a VREG_FAULT.TIMEOUT bit is set
``0x0040``          ``IRQ_STATUS``        [7]     VREG_STRAY     RO      0      a VREG_FAULT.STRAY bit is set
``0x0040``          ``IRQ_STATUS``        [8]     CLK_TIMEOUT    RO      0      a CLK_TIMEOUT bit is set
``0x0040``          ``IRQ_STATUS``        [9]     CLK_STRAY      RO      0      a CLK_STRAY bit is set
``0x0040``          ``IRQ_STATUS``        [10]    RM_OVERFLOW    RO      0      an RM_OVERFLOW bit is set
``0x0040``          ``IRQ_STATUS``        [11]    DROOP          RO      0      a DROOP_STATUS bit is set
``0x0040``          ``IRQ_STATUS``        [12]    IDLE_FAULT     RO      0      an IDLE_FAULT bit is set
``0x0040``          ``IRQ_STATUS``        [13]    LOOP_REFUSED   W1C     0      a write setting LOOP_EN was refused, OP_TABLE_OK was 0
``0x0044``          ``IRQ_ENABLE``        [0]     TRIP           RW      0      enable of IRQ_STATUS.TRIP
``0x0044``          ``IRQ_ENABLE``        [1]     CRITICAL       RW      0      enable of IRQ_STATUS.CRITICAL
``0x0044``          ``IRQ_ENABLE``        [2]     EXT_HOT        RW      0      enable of IRQ_STATUS.EXT_HOT
``0x0044``          ``IRQ_ENABLE``        [3]     PKG_FLOORED    RW      0      enable of IRQ_STATUS.PKG_FLOORED
``0x0044``          ``IRQ_ENABLE``        [4]     RAIL_FLOORED   RW      0      enable of IRQ_STATUS.RAIL_FLOORED
``0x0044``          ``IRQ_ENABLE``        [5]     THERM_FLOORED  RW      0      enable of IRQ_STATUS.THERM_FLOORED
``0x0044``          ``IRQ_ENABLE``        [6]     VREG_TIMEOUT   RW      0      enable of IRQ_STATUS.VREG_TIMEOUT
``0x0044``          ``IRQ_ENABLE``        [7]     VREG_STRAY     RW      0      enable of IRQ_STATUS.VREG_STRAY
``0x0044``          ``IRQ_ENABLE``        [8]     CLK_TIMEOUT    RW      0      enable of IRQ_STATUS.CLK_TIMEOUT
``0x0044``          ``IRQ_ENABLE``        [9]     CLK_STRAY      RW      0      enable of IRQ_STATUS.CLK_STRAY
``0x0044``          ``IRQ_ENABLE``        [10]    RM_OVERFLOW    RW      0      enable of IRQ_STATUS.RM_OVERFLOW
``0x0044``          ``IRQ_ENABLE``        [11]    DROOP          RW      0      enable of IRQ_STATUS.DROOP
``0x0044``          ``IRQ_ENABLE``        [12]    IDLE_FAULT     RW      0      enable of IRQ_STATUS.IDLE_FAULT
``0x0044``          ``IRQ_ENABLE``        [13]    LOOP_REFUSED   RW      0      enable of IRQ_STATUS.LOOP_REFUSED
``0x0048``          ``RAIL_FLOORED``      [7:0]   RAIL           W1C     0      bit r: rail r floored (budget.rail_floored)
``0x004C``          ``VREG_FAULT``        [7:0]   TIMEOUT        W1C     0      bit r: regulator timeout of rail r
``0x004C``          ``VREG_FAULT``        [15:8]  STRAY          W1C     0      bit r: stray regulator acknowledge of rail r
``0x0050 + 0x4 w``  ``TRIP[w]``           [31:0]  CORE           W1C     0      bit i: core 32w + i tripped (status.trip_set)
``0x0058 + 0x4 w``  ``THERM_FLOORED[w]``  [31:0]  CORE           W1C     0      bit i: core 32w + i thermal scope floored
``0x0060 + 0x4 w``  ``CLK_TIMEOUT[w]``    [31:0]  CORE           W1C     0      bit i: clock-generator timeout of core 32w + i
``0x0068 + 0x4 w``  ``CLK_STRAY[w]``      [31:0]  CORE           W1C     0      bit i: stray clock-generator acknowledge of core 32w + i
``0x0070``          ``RM_OVERFLOW``       [7:0]   RAIL           W1C     0      bit r: a rail model step of rail r saturated (status.rm_overflow_set)
``0x0078 + 0x4 w``  ``DROOP_STATUS[w]``   [31:0]  CORE           W1C     0      bit i: clock stretch of core 32w + i rose (status.droop_set)
``0x0090 + 0x4 w``  ``IDLE_FAULT[w]``     [31:0]  CORE           W1C     0      bit i: idle handshake timeout of core 32w + i (status.idle_fault)
==================  ====================  ======  =============  ======  =====  ========================================================================================================

====================  ==========================  ======
Register              Entries                     Stride
====================  ==========================  ======
``TRIP[w]``           NUM_CORES / 32, rounded up  0x4
``THERM_FLOORED[w]``  NUM_CORES / 32, rounded up  0x4
``CLK_TIMEOUT[w]``    NUM_CORES / 32, rounded up  0x4
``CLK_STRAY[w]``      NUM_CORES / 32, rounded up  0x4
``DROOP_STATUS[w]``   NUM_CORES / 32, rounded up  0x4
``IDLE_FAULT[w]``     NUM_CORES / 32, rounded up  0x4
====================  ==========================  ======

.. regmap-end

Thermal manager
~~~~~~~~~~~~~~~

The trip and critical limits reset to the highest temperature code (0x3FF).
Both compares are "at or above", so until you program the limits a core trips,
and the block shuts down, only on samples of that code.

.. regmap-begin: thermal-manager

==========  ================  =======  =====  ======  =====  =================================================
Offset      Register          Bits     Field  Access  Reset  Meaning
==========  ================  =======  =====  ======  =====  =================================================
``0x0080``  ``THERM_FILTER``  [2:0]    SHIFT  RW      2      filter shift k (cfg.filt_shift)
``0x0084``  ``THERM_TRIP``    [9:0]    LIMIT  RW      0x3FF  trip limit, temperature code (cfg.trip_limit)
``0x0084``  ``THERM_TRIP``    [19:16]  LEVEL  RW      0      cap of a tripped core (cfg.trip_level)
``0x0088``  ``THERM_CRIT``    [9:0]    LIMIT  RW      0x3FF  critical limit, temperature code (cfg.crit_limit)
``0x008C``  ``THERM_HOT``     [3:0]    LEVEL  RW      0      cap while external hot is active (cfg.hot_level)
``0x008C``  ``THERM_HOT``     [31:16]  HOLD   RW      0      external hot hold, cycles (cfg.hot_hold)
==========  ================  =======  =====  ======  =====  =================================================

.. regmap-end

Capping loop
~~~~~~~~~~~~

.. regmap-begin: capping-loop

==================  =====================  =======  =====  ======  ==========  ================================================================================================================
Offset              Register               Bits     Field  Access  Reset       Meaning
==================  =====================  =======  =====  ======  ==========  ================================================================================================================
``0x00A0``          ``CAP_PKG_LIMIT``      [29:0]   LIMIT  RW      0x3FFFFFFF  package power limit, 2^-16 W (cfg.pkg_limit)
``0x00A4``          ``CAP_THERM_LIMIT``    [9:0]    LIMIT  RW      0x3FF       thermal control limit, temperature code (cfg.therm_limit)
``0x00A8``          ``CAP_PKG_GAIN``       [15:0]   KP     RW      0           proportional gain, UQ8.8
``0x00A8``          ``CAP_PKG_GAIN``       [31:16]  KI     RW      0           integral gain, UQ8.8
``0x00AC``          ``CAP_RAIL_GAIN``      [15:0]   KP     RW      0           proportional gain, UQ8.8
``0x00AC``          ``CAP_RAIL_GAIN``      [31:16]  KI     RW      0           integral gain, UQ8.8
``0x00B0``          ``CAP_THERM_GAIN``     [15:0]   KP     RW      0           proportional gain, UQ8.8
``0x00B0``          ``CAP_THERM_GAIN``     [31:16]  KI     RW      0           integral gain, UQ8.8
``0x00B4``          ``CAP_PKG_MAX``        [29:0]   MAX    RW      0x3FFFFFFF  package output maximum, 2^-16 W (cfg.pkg_max)
``0x00B8``          ``CAP_RAIL_MAX``       [29:0]   MAX    RW      0x3FFFFFFF  rail output maximum, 2^-16 W (cfg.rail_max)
``0x00BC``          ``CAP_CORE_MAX``       [23:0]   MAX    RW      0xFFFFFF    core output maximum, 2^-16 W (cfg.core_max)
``0x00C0 + 0x4 r``  ``CAP_RAIL_LIMIT[r]``  [26:0]   LIMIT  RW      0x7FFFFFF   rail current limit, 2^-16 A (cfg.rail_limit)
``0x01D8``          ``CAP_PKG_TRIM``       [29:0]   TRIM   RO      0           hybrid set-point trim in force, 2^-16 W (budget.pkg_trim)
``0x01DC``          ``CAP_PKG_DELTA``      [31:0]   DELTA  RO      0           package predictor term of the last capping result, 2^-16 W, signed 31 bits sign-extended (budget.pkg_used_delta)
``0x01E0 + 0x4 r``  ``CAP_RAIL_DELTA[r]``  [31:0]   DELTA  RO      0           rail predictor term of the last capping result, 2^-16 A, signed 28 bits sign-extended (budget.rail_used_delta)
==================  =====================  =======  =====  ======  ==========  ================================================================================================================

=====================  =========  ======
Register               Entries    Stride
=====================  =========  ======
``CAP_RAIL_LIMIT[r]``  NUM_RAILS  0x4
``CAP_RAIL_DELTA[r]``  NUM_RAILS  0x4
=====================  =========  ======

.. regmap-end

``CAP_PKG_DELTA`` and ``CAP_RAIL_DELTA[r]`` hold the predictor terms that the
capping loop added to the package power and to the current of rail r in its
last completed period (``d_pkg`` and ``d_rail[r]`` in the chapter *Capping
loop*, 0 where that period started before the first ``budget.pred_valid``).
They are taken on the edge that ends the cycle with ``budget.valid`` high,
so a read between ``budget.valid`` and the first result of the next period
returns the terms that belong to ``PKG_GRANT`` and every ``RAIL_BUDGET``.
A period that ends without ``budget.valid`` leaves them unchanged. Both are
read with no wait state, so that you can read them together with the grant.

``CAP_PKG_TRIM`` is placed at 0x01D8, the free word just below
``CAP_PKG_DELTA``. It reads ``budget.pkg_trim``, the set-point trim that the
package controller uses in the period in flight under the hybrid policy. It
reads 0 under every other policy and while the loop is disabled. The cycle in
which it takes a new period's value is given in the section *Hybrid set point*
of the chapter *Capping loop*.

Budget allocator
~~~~~~~~~~~~~~~~

``ALLOC_WAKE_ACTIVITY`` is an activity term per core clock per PMU cycle, the
unit of ``a[c]`` in the chapter *Budget allocator*. ``ALLOC_MIN_ACTIVITY`` is
compared with the window's own activity term, the value of ``CORE_ACTIVITY``.

.. regmap-begin: budget-allocator

==========  =======================  ======  ========  ======  =====  =============================================================
Offset      Register                 Bits    Field     Access  Reset  Meaning
==========  =======================  ======  ========  ======  =====  =============================================================
``0x00E0``  ``ALLOC_WAKE_ACTIVITY``  [23:0]  ACTIVITY  RW      0      activity term of a gated or idle core (cfg.wake_activity)
``0x00E4``  ``ALLOC_MIN_ACTIVITY``   [23:0]  ACTIVITY  RW      0      activity below which a core counts as idle (cfg.min_activity)
==========  =======================  ======  ========  ======  =====  =============================================================

.. regmap-end

Allocation policies
~~~~~~~~~~~~~~~~~~~

``CTRL.POLICY`` selects the allocation policy, and the registers below set the
policies other than equal share (see the chapter *Budget allocator*).
``POL_COUNT`` is used by the power and gradient policies and ``POL_CLASS`` by
the priority policy. ``POL_HYBRID`` sets the package set-point trim of the
hybrid policy, which the capping loop latches with ``POLICY`` in the start
cycle of every period (see the chapter *Capping loop*). Every field is plain
read and write and can be changed at any time.

.. regmap-begin: allocation-policies

==================  ================  =======  ======  ======  =====  ===================================================================
Offset              Register          Bits     Field   Access  Reset  Meaning
==================  ================  =======  ======  ======  =====  ===================================================================
``0x0B40``          ``POL_COUNT``     [5:0]    COUNT   RW      1      cores moved per period, power and gradient policies (cfg.pol_count)
``0x0B44``          ``POL_HYBRID``    [15:0]   GAIN    RW      0      set-point trim per rail code of shortfall, UQ8.8 (cfg.pol_gain)
``0x0B44``          ``POL_HYBRID``    [31:16]  GUARD   RW      0      rail margin to keep, signed rail codes (cfg.pol_guard)
``0x0B80 + 0x4 w``  ``POL_CLASS[w]``  [3:0]    CLASS0  RW      0      priority class of core 8w + 0 (cfg.pol_class)
``0x0B80 + 0x4 w``  ``POL_CLASS[w]``  [7:4]    CLASS1  RW      0      priority class of core 8w + 1 (cfg.pol_class)
``0x0B80 + 0x4 w``  ``POL_CLASS[w]``  [11:8]   CLASS2  RW      0      priority class of core 8w + 2 (cfg.pol_class)
``0x0B80 + 0x4 w``  ``POL_CLASS[w]``  [15:12]  CLASS3  RW      0      priority class of core 8w + 3 (cfg.pol_class)
``0x0B80 + 0x4 w``  ``POL_CLASS[w]``  [19:16]  CLASS4  RW      0      priority class of core 8w + 4 (cfg.pol_class)
``0x0B80 + 0x4 w``  ``POL_CLASS[w]``  [23:20]  CLASS5  RW      0      priority class of core 8w + 5 (cfg.pol_class)
``0x0B80 + 0x4 w``  ``POL_CLASS[w]``  [27:24]  CLASS6  RW      0      priority class of core 8w + 6 (cfg.pol_class)
``0x0B80 + 0x4 w``  ``POL_CLASS[w]``  [31:28]  CLASS7  RW      0      priority class of core 8w + 7 (cfg.pol_class)
==================  ================  =======  ======  ======  =====  ===================================================================

================  =============  ======
Register          Entries        Stride
================  =============  ======
``POL_CLASS[w]``  NUM_CORES / 8  0x4
================  =============  ======

.. regmap-end

Operating-point sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~

Byte b of ``SEQ_SW_LIMIT[w]`` holds the software floor (bits [3:0]) and
ceiling (bits [7:4]) of core 4w + b. ``OP_POINT[l]`` gives the clock code and
minimum regulator code of level l.

.. regmap-begin: operating-point-sequencer

==================  ====================  =======  ========  ======  ======  ===================================================
Offset              Register              Bits     Field     Access  Reset   Meaning
==================  ====================  =======  ========  ======  ======  ===================================================
``0x0100``          ``SEQ_SLEW``          [11:0]   STEP      RW      0x100   rail codes per cycle, UQ4.8 (cfg.slew_step)
``0x0104``          ``SEQ_SETTLE``        [15:0]   CYCLES    RW      64      settle time after a slew (cfg.settle)
``0x0108``          ``SEQ_VREG_TIMEOUT``  [15:0]   CYCLES    RW      0x1000  regulator handshake timeout (cfg.vreg_timeout)
``0x010C``          ``SEQ_CLK_TIMEOUT``   [15:0]   CYCLES    RW      0x1000  clock-generator handshake timeout (cfg.clk_timeout)
``0x0140 + 0x4 w``  ``SEQ_SW_LIMIT[w]``   [3:0]    FLOOR0    RW      0       software floor of core 4w + 0
``0x0140 + 0x4 w``  ``SEQ_SW_LIMIT[w]``   [7:4]    CEIL0     RW      15      software ceiling of core 4w + 0
``0x0140 + 0x4 w``  ``SEQ_SW_LIMIT[w]``   [11:8]   FLOOR1    RW      0       software floor of core 4w + 1
``0x0140 + 0x4 w``  ``SEQ_SW_LIMIT[w]``   [15:12]  CEIL1     RW      15      software ceiling of core 4w + 1
``0x0140 + 0x4 w``  ``SEQ_SW_LIMIT[w]``   [19:16]  FLOOR2    RW      0       software floor of core 4w + 2
``0x0140 + 0x4 w``  ``SEQ_SW_LIMIT[w]``   [23:20]  CEIL2     RW      15      software ceiling of core 4w + 2
``0x0140 + 0x4 w``  ``SEQ_SW_LIMIT[w]``   [27:24]  FLOOR3    RW      0       software floor of core 4w + 3
``0x0140 + 0x4 w``  ``SEQ_SW_LIMIT[w]``   [31:28]  CEIL3     RW      15      software ceiling of core 4w + 3
``0x0180 + 0x4 l``  ``OP_POINT[l]``       [7:0]    CLK_CODE  RWL     0       clock-generator code of level l (cfg.op_clk_code)
``0x0180 + 0x4 l``  ``OP_POINT[l]``       [15:8]   VMIN      RWL     0       minimum regulator code of level l (cfg.op_vmin)
==================  ====================  =======  ========  ======  ======  ===================================================

===================  =============  ======
Register             Entries        Stride
===================  =============  ======
``SEQ_SW_LIMIT[w]``  NUM_CORES / 4  0x4
``OP_POINT[l]``      NUM_LEVELS     0x4
===================  =============  ======

.. regmap-end

Estimation tables
~~~~~~~~~~~~~~~~~

Reads and writes reach the shadow bank. ``EST_LEAK`` holds the 9 by 9
leakage grid, so ``LEAK_ENTRIES`` is 81, and entry i is grid point
i = 9 vi + ti (see the chapter *Power estimator*). ``EST_FREQ`` holds the
level frequency alone. Its bits [31:16] are reserved, so software that still
writes a reciprocal there reads back 0.

.. regmap-begin: estimation-tables

==================  ================  ======  =====  ======  =====  =====================================================
Offset              Register          Bits    Field  Access  Reset  Meaning
==================  ================  ======  =====  ======  =====  =====================================================
``0x0200 + 0x4 e``  ``EST_COEF[e]``   [15:0]  COEF   RW      0      event coefficient, UQ0.16 (cfg.coef)
``0x0240 + 0x4 l``  ``EST_FREQ[l]``   [15:0]  FREQ   RW      0      level frequency, UQ4.12 (cfg.level_freq)
``0x0280``          ``EST_RET_FRAC``  [7:0]   FRAC   RW      0      retention fraction of leakage, 1/256 (cfg.ret_frac)
``0x0300 + 0x4 i``  ``EST_LEAK[i]``   [15:0]  LEAK   RW      0      leakage grid entry 9 vi + ti, 2^-12 W (cfg.leak_grid)
==================  ================  ======  =====  ======  =====  =====================================================

===============  ============  ======
Register         Entries       Stride
===============  ============  ======
``EST_COEF[e]``  NUM_EVENTS    0x4
``EST_FREQ[l]``  NUM_LEVELS    0x4
``EST_LEAK[i]``  LEAK_ENTRIES  0x4
===============  ============  ======

.. regmap-end

Rail model
~~~~~~~~~~

``RM_<term>[r]`` holds the shadow coefficients of rail r in the order A11,
A12, A21, A22, B1, B2, C1, C2, D1, D2, and reads return the shadow. The rail
model steps with its active set, which is all zero after reset. A write of 1
to ``RM_CTRL.APPLY`` pulses ``cfg.rm_apply`` in the cycle in which the write
completes. ``APPLY_PENDING`` is then set, and at the next frame start the rail
model copies the shadow set of every rail into the active set at once and
clears it. You should write every coefficient first and then apply, because a
coefficient written after the copy waits for the next apply. ``ENABLE`` and
``RM_HORIZON`` act at the rail model's next step.

.. regmap-begin: rail-model

===================  ==============  ======  =============  ======  =====  ========================================================================
Offset               Register        Bits    Field          Access  Reset  Meaning
===================  ==============  ======  =============  ======  =====  ========================================================================
``0x0800 + 0x40 r``  ``RM_A11[r]``   [31:0]  COEF           RW      0      shadow coefficient A11, signed Q11.20 (cfg.rm_coef)
``0x0804 + 0x40 r``  ``RM_A12[r]``   [31:0]  COEF           RW      0      shadow coefficient A12, signed Q11.20 (cfg.rm_coef)
``0x0808 + 0x40 r``  ``RM_A21[r]``   [31:0]  COEF           RW      0      shadow coefficient A21, signed Q11.20 (cfg.rm_coef)
``0x080C + 0x40 r``  ``RM_A22[r]``   [31:0]  COEF           RW      0      shadow coefficient A22, signed Q11.20 (cfg.rm_coef)
``0x0810 + 0x40 r``  ``RM_B1[r]``    [31:0]  COEF           RW      0      shadow coefficient B1, signed Q11.20 (cfg.rm_coef)
``0x0814 + 0x40 r``  ``RM_B2[r]``    [31:0]  COEF           RW      0      shadow coefficient B2, signed Q11.20 (cfg.rm_coef)
``0x0818 + 0x40 r``  ``RM_C1[r]``    [31:0]  COEF           RW      0      shadow coefficient C1, signed Q11.20 (cfg.rm_coef)
``0x081C + 0x40 r``  ``RM_C2[r]``    [31:0]  COEF           RW      0      shadow coefficient C2, signed Q11.20 (cfg.rm_coef)
``0x0820 + 0x40 r``  ``RM_D1[r]``    [31:0]  COEF           RW      0      shadow coefficient D1, signed Q11.20 (cfg.rm_coef)
``0x0824 + 0x40 r``  ``RM_D2[r]``    [31:0]  COEF           RW      0      shadow coefficient D2, signed Q11.20 (cfg.rm_coef)
``0x0A00``           ``RM_HORIZON``  [7:0]   STEPS          RW      0      droop prediction horizon, 8-cycle steps (cfg.rm_horizon)
``0x0A04``           ``RM_CTRL``     [0]     ENABLE         RW      0      rail model enable (cfg.rm_enable)
``0x0A04``           ``RM_CTRL``     [1]     APPLY          WO      0      1 copies every shadow coefficient at the next frame start (cfg.rm_apply)
``0x0A04``           ``RM_CTRL``     [8]     APPLY_PENDING  RO      0      apply requested and not yet taken (rail.apply_pending)
===================  ==============  ======  =============  ======  =====  ========================================================================

=============  =========  ======
Register       Entries    Stride
=============  =========  ======
``RM_A11[r]``  NUM_RAILS  0x40
``RM_A12[r]``  NUM_RAILS  0x40
``RM_A21[r]``  NUM_RAILS  0x40
``RM_A22[r]``  NUM_RAILS  0x40
``RM_B1[r]``   NUM_RAILS  0x40
``RM_B2[r]``   NUM_RAILS  0x40
``RM_C1[r]``   NUM_RAILS  0x40
``RM_C2[r]``   NUM_RAILS  0x40
``RM_D1[r]``   NUM_RAILS  0x40
``RM_D2[r]``   NUM_RAILS  0x40
=============  =========  ======

.. regmap-end

Droop response
~~~~~~~~~~~~~~

The thresholds and times are read by the droop response every cycle, so a
write acts from the cycle after it completes. Stretch and throttle are raised
when the droop code is at or above ``THRESHOLD`` and released below
``RELEASE``.

.. regmap-begin: droop-response

==========  ==================  ======  =========  ======  ======  ======================================================
Offset      Register            Bits    Field      Access  Reset   Meaning
==========  ==================  ======  =========  ======  ======  ======================================================
``0x0A40``  ``DROOP_STRETCH``   [3:0]   THRESHOLD  RW      15      droop code at or above which clock stretch is raised
``0x0A40``  ``DROOP_STRETCH``   [11:8]  RELEASE    RW      15      droop code below which clock stretch may be released
``0x0A44``  ``DROOP_THROTTLE``  [3:0]   THRESHOLD  RW      15      droop code at or above which issue throttle is raised
``0x0A44``  ``DROOP_THROTTLE``  [11:8]  RELEASE    RW      15      droop code below which issue throttle may be released
``0x0A48``  ``DROOP_PERSIST``   [15:0]  CYCLES     RW      0xFFFF  stretch cycles per escalation step (cfg.droop_persist)
``0x0A4C``  ``DROOP_RELEASE``   [15:0]  CYCLES     RW      0xFFFF  quiet cycles per release step (cfg.droop_release)
==========  ==================  ======  =========  ======  ======  ======================================================

.. regmap-end

Ramp limiter
~~~~~~~~~~~~

``RAMP_STEP[l]`` is the worst-case current step of a core that enters level l.
The limiter reads these registers every cycle, and the chapter *Ramp limiter*
states when a change takes effect on requests already waiting.

.. regmap-begin: ramp-limiter

==================  ===================  ======  =======  ======  ====================  ===========================================================
Offset              Register             Bits    Field    Access  Reset                 Meaning
==================  ===================  ======  =======  ======  ====================  ===========================================================
``0x0A80``          ``RAMP_CONCURRENT``  [3:0]   MAX      RW      1                     ramps at once per rail, 0 counts as 1 (cfg.ramp_concurrent)
``0x0A84``          ``RAMP_BUCKET``      [26:0]  SIZE     RW      0x7FFFFFF             token bucket size, 2^-16 A (cfg.ramp_bucket)
``0x0A88``          ``RAMP_REFILL``      [23:0]  RATE     RW      1                     refill per cycle, 2^-16 A (cfg.ramp_refill)
``0x0A8C``          ``RAMP_TIME``        [15:0]  CYCLES   RW      0xFFFF                slot hold time of a grant, 0 holds none (cfg.ramp_time)
``0x0A90``          ``RAMP_AGE``         [15:0]  CYCLES   RW      0x80                  wait after which a request is aged (cfg.ramp_age)
``0x0AC0 + 0x4 l``  ``RAMP_STEP[l]``     [23:0]  CURRENT  RW      0xFFFFF + 0x100000 l  worst-case current step to level l, 2^-16 A (cfg.ramp_step)
==================  ===================  ======  =======  ======  ====================  ===========================================================

================  ==========  ======
Register          Entries     Stride
================  ==========  ======
``RAMP_STEP[l]``  NUM_LEVELS  0x4
================  ==========  ======

.. regmap-end

Idle states
~~~~~~~~~~~

``IDLE_TIMEOUT`` bounds every timed wait of the idle handshakes (each
acknowledge wait and the wait for the clock), and ``IDLE_WAKE`` is the level a
core wakes to. The faults are in ``IDLE_FAULT``
(see *Status and interrupts*).

.. regmap-begin: idle-states

==========  ================  ======  ======  ======  ======  ==============================================================
Offset      Register          Bits    Field   Access  Reset   Meaning
==========  ================  ======  ======  ======  ======  ==============================================================
``0x0B00``  ``IDLE_TIMEOUT``  [15:0]  CYCLES  RW      0x1000  acknowledge timeout of every idle handshake (cfg.idle_timeout)
``0x0B04``  ``IDLE_WAKE``     [3:0]   LEVEL   RW      0       wake level (cfg.wake_level)
==========  ================  ======  ======  ======  ======  ==============================================================

.. regmap-end

Telemetry
~~~~~~~~~

A write of 1 to ``TEL_CTRL.SNAPSHOT`` pulses ``cfg.tel_snapshot`` in the cycle
in which the write completes, and the telemetry unit copies every counter into
its snapshot on that edge. ``TEL_SCALE`` scales the energy increment of each
window (``est.power`` x ``TEL_SCALE``). Its reset value, 256.0, makes one
counter code 2^-16 W x 1 cycle.

.. regmap-begin: telemetry

==========  =============  ======  ========  ======  =========  ===========================================================
Offset      Register       Bits    Field     Access  Reset      Meaning
==========  =============  ======  ========  ======  =========  ===========================================================
``0x6000``  ``TEL_CTRL``   [0]     SNAPSHOT  WO      0          1 copies every counter into the snapshot (cfg.tel_snapshot)
``0x6004``  ``TEL_SCALE``  [31:0]  SCALE     RW      0x1000000  energy per power code and window, UQ16.16 (cfg.tel_scale)
==========  =============  ======  ========  ======  =========  ===========================================================

.. regmap-end

Per-core observation
~~~~~~~~~~~~~~~~~~~~

Core c has eight words at 0x4000 + 0x20 c. Reads take 2 wait states. After
reset the sequencer holds every core's level and ceiling at 15, so ``CORE_LEVEL``
reads 15 in ``LEVEL`` and ``CEILING`` until the core's first acknowledged
clock handshake.

``CORE_LEVEL.REASON`` encodes the binding limit of the allocation:

=====  =================  ====================================================
Code   Name               Meaning
=====  =================  ====================================================
0      ``LIMIT_NONE``     the core is at its effective ceiling
1      ``LIMIT_PACKAGE``  the package share binds
2      ``LIMIT_RAIL``     the rail share binds
3      ``LIMIT_THERMAL``  the thermal budget binds
4      ``LIMIT_FLOOR``    the core is at its floor and priced above its budget
=====  =================  ====================================================

.. regmap-begin: per-core-observation

===================  ========================  =======  =========  ======  =====  ===============================================
Offset               Register                  Bits     Field      Access  Reset  Meaning
===================  ========================  =======  =========  ======  =====  ===============================================
``0x4000 + 0x20 c``  ``CORE_POWER[c]``         [23:0]   POWER      RO      0      power, 2^-16 W (est.power)
``0x4004 + 0x20 c``  ``CORE_CURRENT[c]``       [23:0]   CURRENT    RO      0      current, 2^-16 A (est.current)
``0x4008 + 0x20 c``  ``CORE_ACTIVITY[c]``      [23:0]   ACTIVITY   RO      0      activity term, 2^-16 W at Vref (est.activity)
``0x400C + 0x20 c``  ``CORE_LEAKAGE[c]``       [23:0]   LEAKAGE    RO      0      leakage, 2^-16 W (est.leakage)
``0x4010 + 0x20 c``  ``CORE_TEMP[c]``          [9:0]    TEMP       RO      0      filtered temperature (temp.temp)
``0x4010 + 0x20 c``  ``CORE_TEMP[c]``          [16]     TRIP       RO      0      trip state (temp.trip)
``0x4014 + 0x20 c``  ``CORE_LEVEL[c]``         [3:0]    LEVEL      RO      0      level in force (opstate.level)
``0x4014 + 0x20 c``  ``CORE_LEVEL[c]``         [7:4]    CEILING    RO      0      frequency ceiling (opstate.ceiling)
``0x4014 + 0x20 c``  ``CORE_LEVEL[c]``         [11:8]   COMMITTED  RO      0      committed target (opstate.committed)
``0x4014 + 0x20 c``  ``CORE_LEVEL[c]``         [15:12]  TARGET     RO      0      allocated target (target.level)
``0x4014 + 0x20 c``  ``CORE_LEVEL[c]``         [18:16]  REASON     RO      0      binding limit, limit_e (target.reason)
``0x4014 + 0x20 c``  ``CORE_LEVEL[c]``         [23:20]  EST_LEVEL  RO      0      level of the committed window (est.level)
``0x4014 + 0x20 c``  ``CORE_LEVEL[c]``         [24]     GATED      RO      0      gated in the committed window (est.gated)
``0x4014 + 0x20 c``  ``CORE_LEVEL[c]``         [28]     FAULT      RO      0      clock channel faulted (opstate.core_fault)
``0x4018 + 0x20 c``  ``CORE_BUDGET[c]``        [23:0]   BUDGET     RO      0      allocated budget, 2^-16 W (target.budget)
``0x401C + 0x20 c``  ``CORE_THERM_BUDGET[c]``  [23:0]   BUDGET     RO      0      thermal budget, 2^-16 W (budget.thermal_budget)
===================  ========================  =======  =========  ======  =====  ===============================================

========================  =========  ======
Register                  Entries    Stride
========================  =========  ======
``CORE_POWER[c]``         NUM_CORES  0x20
``CORE_CURRENT[c]``       NUM_CORES  0x20
``CORE_ACTIVITY[c]``      NUM_CORES  0x20
``CORE_LEAKAGE[c]``       NUM_CORES  0x20
``CORE_TEMP[c]``          NUM_CORES  0x20
``CORE_LEVEL[c]``         NUM_CORES  0x20
``CORE_BUDGET[c]``        NUM_CORES  0x20
``CORE_THERM_BUDGET[c]``  NUM_CORES  0x20
========================  =========  ======

.. regmap-end

Per-rail observation
~~~~~~~~~~~~~~~~~~~~

Rail r has eight words at 0x5000 + 0x20 r. Reads take 2 wait states. Before
the first regulator request after reset, ``RAIL_VFORCE`` reads the top
regulator code, 255 x 200 (51,000), whatever the operating-point table holds.

.. regmap-begin: per-rail-observation

===================  ===================  ======  ========  ======  =====  ==============================================
Offset               Register             Bits    Field     Access  Reset  Meaning
===================  ===================  ======  ========  ======  =====  ==============================================
``0x5000 + 0x20 r``  ``RAIL_POWER[r]``    [26:0]  POWER     RO      0      power, 2^-16 W (est.rail_power)
``0x5004 + 0x20 r``  ``RAIL_CURRENT[r]``  [26:0]  CURRENT   RO      0      current, 2^-16 A (est.rail_current)
``0x5008 + 0x20 r``  ``RAIL_VAVG[r]``     [15:0]  VAVG      RO      0      window-average voltage, 25 uV (est.rail_vavg)
``0x500C + 0x20 r``  ``RAIL_SCALE[r]``    [15:0]  SCALE     RO      0      (V/Vref)^2, UQ2.14 (est.rail_scale)
``0x5010 + 0x20 r``  ``RAIL_VFORCE[r]``   [15:0]  VFORCE    RO      0      voltage in force, 25 uV (opstate.vforce)
``0x5014 + 0x20 r``  ``RAIL_VCODE[r]``    [7:0]   SETPOINT  RO      0      regulator set point (opstate.setpoint)
``0x5014 + 0x20 r``  ``RAIL_VCODE[r]``    [15:8]  VFLOOR    RO      0      voltage floor (opstate.vfloor)
``0x5014 + 0x20 r``  ``RAIL_VCODE[r]``    [16]    FAULT     RO      0      regulator channel faulted (opstate.rail_fault)
``0x5018 + 0x20 r``  ``RAIL_BUDGET[r]``   [29:0]  BUDGET    RO      0      rail budget, 2^-16 W (budget.rail_budget)
``0x501C + 0x20 r``  ``RAIL_RECIP[r]``    [22:0]  RECIP     RO      0      reciprocal voltage, UQ3.20 (est.rail_recip)
===================  ===================  ======  ========  ======  =====  ==============================================

===================  =========  ======
Register             Entries    Stride
===================  =========  ======
``RAIL_POWER[r]``    NUM_RAILS  0x20
``RAIL_CURRENT[r]``  NUM_RAILS  0x20
``RAIL_VAVG[r]``     NUM_RAILS  0x20
``RAIL_SCALE[r]``    NUM_RAILS  0x20
``RAIL_VFORCE[r]``   NUM_RAILS  0x20
``RAIL_VCODE[r]``    NUM_RAILS  0x20
``RAIL_BUDGET[r]``   NUM_RAILS  0x20
``RAIL_RECIP[r]``    NUM_RAILS  0x20
===================  =========  ======

.. regmap-end

Per-core unit observation
~~~~~~~~~~~~~~~~~~~~~~~~~

Core c has two more words at 0x4800 + 0x20 c, with the state of the droop
response and the idle-state unit. The other six words of each core are
unmapped. Reads take 2 wait states.

.. regmap-begin: per-core-unit-observation

===================  =================  =======  ===========  ======  =====  ================================================================================
Offset               Register           Bits     Field        Access  Reset  Meaning
===================  =================  =======  ===========  ======  =====  ================================================================================
``0x4800 + 0x20 c``  ``CORE_DROOP[c]``  [3:0]    CAP          RO      15     droop cap (droop_cap.cap)
``0x4800 + 0x20 c``  ``CORE_DROOP[c]``  [4]      STRETCH      RO      0      clock stretch (droop.stretch)
``0x4800 + 0x20 c``  ``CORE_DROOP[c]``  [5]      THROTTLE     RO      0      issue throttle (droop.throttle)
``0x4800 + 0x20 c``  ``CORE_DROOP[c]``  [6]      HOLD         RO      0      voltage decrease held (droop.hold)
``0x4800 + 0x20 c``  ``CORE_DROOP[c]``  [7]      ACTIVE       RO      0      droop response active (droop.active)
``0x4800 + 0x20 c``  ``CORE_DROOP[c]``  [15:8]   ESCALATIONS  RO      0      escalation steps, saturating (droop.escalations)
``0x4804 + 0x20 c``  ``CORE_IDLE[c]``   [1:0]    STATE        RO      0      idle state: 0 active, 1 clock gated, 2 power gated, 3 in transition (idle.state)
``0x4804 + 0x20 c``  ``CORE_IDLE[c]``   [4]      POWERED      RO      0      switch on and power good (idle.powered)
``0x4804 + 0x20 c``  ``CORE_IDLE[c]``   [5]      WAKING       RO      0      wake sequence or wake-level cap (idle.waking)
``0x4804 + 0x20 c``  ``CORE_IDLE[c]``   [8]      FAULT        RO      0      idle handshake fault (status.idle_fault)
``0x4804 + 0x20 c``  ``CORE_IDLE[c]``   [12]     RAMP_HOLD    RO      0      a ramp request of the core waits (ramp.hold)
``0x4804 + 0x20 c``  ``CORE_IDLE[c]``   [19:16]  CAP          RO      0      idle cap (idle_cap.cap)
===================  =================  =======  ===========  ======  =====  ================================================================================

=================  =========  ======
Register           Entries    Stride
=================  =========  ======
``CORE_DROOP[c]``  NUM_CORES  0x20
``CORE_IDLE[c]``   NUM_CORES  0x20
=================  =========  ======

.. regmap-end

Per-rail unit observation
~~~~~~~~~~~~~~~~~~~~~~~~~

Rail r has five more words at 0x5100 + 0x20 r, with the outputs of the rail
model and the state of the ramp limiter. The other three words of each rail
are unmapped. Reads take 2 wait states. ``RAIL_VDROOP`` and ``RAIL_MARGIN``
hold 17-bit two's complement values (``vdiff_t``) sign-extended to 32 bits,
so you can read them as signed 32-bit integers.

.. regmap-begin: per-rail-unit-observation

===================  ==================  =======  =======  ======  =====  ===================================================================
Offset               Register            Bits     Field    Access  Reset  Meaning
===================  ==================  =======  =======  ======  =====  ===================================================================
``0x5100 + 0x20 r``  ``RAIL_VMODEL[r]``  [15:0]   VOLTAGE  RO      0      modelled voltage, 25 uV (rail.voltage)
``0x5104 + 0x20 r``  ``RAIL_VDROOP[r]``  [31:0]   DROOP    RO      0      predicted droop, 25 uV, signed 17 bits sign-extended (rail.droop)
``0x5108 + 0x20 r``  ``RAIL_MARGIN[r]``  [31:0]   MARGIN   RO      0      predicted margin, 25 uV, signed 17 bits sign-extended (rail.margin)
``0x510C + 0x20 r``  ``RAMP_STATE[r]``   [4:0]    WAITING  RO      0      requests waiting (ramp.waiting)
``0x510C + 0x20 r``  ``RAMP_STATE[r]``   [11:8]   ACTIVE   RO      0      slots in use (ramp.active)
``0x510C + 0x20 r``  ``RAMP_STATE[r]``   [31:16]  LONGEST  RO      0      longest wait since reset, cycles (ramp.longest_wait)
``0x5110 + 0x20 r``  ``RAMP_TOKENS[r]``  [26:0]   TOKENS   RO      0      token bucket, 2^-16 A (ramp.tokens)
===================  ==================  =======  =======  ======  =====  ===================================================================

==================  =========  ======
Register            Entries    Stride
==================  =========  ======
``RAIL_VMODEL[r]``  NUM_RAILS  0x20
``RAIL_VDROOP[r]``  NUM_RAILS  0x20
``RAIL_MARGIN[r]``  NUM_RAILS  0x20
``RAMP_STATE[r]``   NUM_RAILS  0x20
``RAMP_TOKENS[r]``  NUM_RAILS  0x20
==================  =========  ======

.. regmap-end

Telemetry counters
~~~~~~~~~~~~~~~~~~

The counters are read from the telemetry unit's snapshot, which a write of 1
to ``TEL_CTRL.SNAPSHOT`` takes. Every word reads 0 until the first snapshot
after reset. Read a 64-bit energy counter as its ``LO`` word and then its
``HI`` word. Both come from the same snapshot, because only a ``SNAPSHOT``
write changes it. The 48-bit cycle counters hold bits [47:32] in their ``HI``
word. The wait states of these reads are set by the telemetry unit (see
*Transfers* above), and every write ends in PSLVERR.

.. regmap-begin: telemetry-counters

===================  =========================  ======  ======  ======  =====  ================================================================
Offset               Register                   Bits    Field   Access  Reset  Meaning
===================  =========================  ======  ======  ======  =====  ================================================================
``0x6010``           ``TEL_PKG_ENERGY_LO``      [31:0]  ENERGY  RO      0      package energy bits [31:0], 2^-16 W x cycle
``0x6014``           ``TEL_PKG_ENERGY_HI``      [31:0]  ENERGY  RO      0      package energy bits [63:32], 2^-16 W x cycle
``0x6100 + 0x8 c``   ``TEL_CORE_ENERGY_LO[c]``  [31:0]  ENERGY  RO      0      core energy bits [31:0], 2^-16 W x cycle
``0x6104 + 0x8 c``   ``TEL_CORE_ENERGY_HI[c]``  [31:0]  ENERGY  RO      0      core energy bits [63:32], 2^-16 W x cycle
``0x6300 + 0x8 r``   ``TEL_RAIL_ENERGY_LO[r]``  [31:0]  ENERGY  RO      0      rail energy bits [31:0], 2^-16 W x cycle
``0x6304 + 0x8 r``   ``TEL_RAIL_ENERGY_HI[r]``  [31:0]  ENERGY  RO      0      rail energy bits [63:32], 2^-16 W x cycle
``0x6800 + 0x20 c``  ``TEL_RES_ACTIVE_LO[c]``   [31:0]  CYCLES  RO      0      cycles active, bits [31:0]
``0x6804 + 0x20 c``  ``TEL_RES_ACTIVE_HI[c]``   [15:0]  CYCLES  RO      0      cycles active, bits [47:32]
``0x6808 + 0x20 c``  ``TEL_RES_CGATED_LO[c]``   [31:0]  CYCLES  RO      0      cycles clock-gated, bits [31:0]
``0x680C + 0x20 c``  ``TEL_RES_CGATED_HI[c]``   [15:0]  CYCLES  RO      0      cycles clock-gated, bits [47:32]
``0x6810 + 0x20 c``  ``TEL_RES_PGATED_LO[c]``   [31:0]  CYCLES  RO      0      cycles power-gated, bits [31:0]
``0x6814 + 0x20 c``  ``TEL_RES_PGATED_HI[c]``   [15:0]  CYCLES  RO      0      cycles power-gated, bits [47:32]
``0x7000 + 0x40 c``  ``TEL_THR_PKG_LO[c]``      [31:0]  CYCLES  RO      0      cycles throttled by package limit, bits [31:0]
``0x7004 + 0x40 c``  ``TEL_THR_PKG_HI[c]``      [15:0]  CYCLES  RO      0      cycles throttled by package limit, bits [47:32]
``0x7008 + 0x40 c``  ``TEL_THR_RAIL_LO[c]``     [31:0]  CYCLES  RO      0      cycles throttled by rail limit, bits [31:0]
``0x700C + 0x40 c``  ``TEL_THR_RAIL_HI[c]``     [15:0]  CYCLES  RO      0      cycles throttled by rail limit, bits [47:32]
``0x7010 + 0x40 c``  ``TEL_THR_THERM_LO[c]``    [31:0]  CYCLES  RO      0      cycles throttled by thermal limit, bits [31:0]
``0x7014 + 0x40 c``  ``TEL_THR_THERM_HI[c]``    [15:0]  CYCLES  RO      0      cycles throttled by thermal limit, bits [47:32]
``0x7018 + 0x40 c``  ``TEL_THR_DROOP_LO[c]``    [31:0]  CYCLES  RO      0      cycles throttled by droop response active, bits [31:0]
``0x701C + 0x40 c``  ``TEL_THR_DROOP_HI[c]``    [15:0]  CYCLES  RO      0      cycles throttled by droop response active, bits [47:32]
``0x7020 + 0x40 c``  ``TEL_THR_HOT_LO[c]``      [31:0]  CYCLES  RO      0      cycles throttled by trip, external hot or critical, bits [31:0]
``0x7024 + 0x40 c``  ``TEL_THR_HOT_HI[c]``      [15:0]  CYCLES  RO      0      cycles throttled by trip, external hot or critical, bits [47:32]
``0x7028 + 0x40 c``  ``TEL_THR_RAMP_LO[c]``     [31:0]  CYCLES  RO      0      cycles throttled by ramp request waiting, bits [31:0]
``0x702C + 0x40 c``  ``TEL_THR_RAMP_HI[c]``     [15:0]  CYCLES  RO      0      cycles throttled by ramp request waiting, bits [47:32]
===================  =========================  ======  ======  ======  =====  ================================================================

=========================  =========  ======
Register                   Entries    Stride
=========================  =========  ======
``TEL_CORE_ENERGY_LO[c]``  NUM_CORES  0x8
``TEL_CORE_ENERGY_HI[c]``  NUM_CORES  0x8
``TEL_RAIL_ENERGY_LO[r]``  NUM_RAILS  0x8
``TEL_RAIL_ENERGY_HI[r]``  NUM_RAILS  0x8
``TEL_RES_ACTIVE_LO[c]``   NUM_CORES  0x20
``TEL_RES_ACTIVE_HI[c]``   NUM_CORES  0x20
``TEL_RES_CGATED_LO[c]``   NUM_CORES  0x20
``TEL_RES_CGATED_HI[c]``   NUM_CORES  0x20
``TEL_RES_PGATED_LO[c]``   NUM_CORES  0x20
``TEL_RES_PGATED_HI[c]``   NUM_CORES  0x20
``TEL_THR_PKG_LO[c]``      NUM_CORES  0x40
``TEL_THR_PKG_HI[c]``      NUM_CORES  0x40
``TEL_THR_RAIL_LO[c]``     NUM_CORES  0x40
``TEL_THR_RAIL_HI[c]``     NUM_CORES  0x40
``TEL_THR_THERM_LO[c]``    NUM_CORES  0x40
``TEL_THR_THERM_HI[c]``    NUM_CORES  0x40
``TEL_THR_DROOP_LO[c]``    NUM_CORES  0x40
``TEL_THR_DROOP_HI[c]``    NUM_CORES  0x40
``TEL_THR_HOT_LO[c]``      NUM_CORES  0x40
``TEL_THR_HOT_HI[c]``      NUM_CORES  0x40
``TEL_THR_RAMP_LO[c]``     NUM_CORES  0x40
``TEL_THR_RAMP_HI[c]``     NUM_CORES  0x40
=========================  =========  ======

.. regmap-end

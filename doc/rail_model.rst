Rail model
==========

The rail model (``msk_rail_model``) keeps a discrete second-order model of
every supply rail and publishes, once per 8-cycle step, each rail's modelled
voltage, its predicted droop and its margin over the table voltage of its
fastest core. The method is the supply voltage estimation of *Power Emulation
and DVFS for Smart-Card Multiprocessors*, sections *Supply Voltage Analysis*
and *Supply Voltage Estimation Unit*. That unit models a supply through a
resistance into a capacitor with a constant exponential term. Here the supply
has series inductance as well, and software loads the coefficients of the
exact discretization of the whole circuit, so the model is exact at every step
for its inputs and only rounding separates it from the circuit.

Each rail is a regulator set point ``V_set`` behind a series resistance ``R``
and inductance ``L``, feeding the node voltage ``v`` across the decoupling
capacitance ``C``, from which the cores draw the load current ``I``::

   L di/dt = V_set - R i - v
   C dv/dt = i - I

The unit has one shared pipeline that takes one rail per cycle, so every rail
is stepped once every 8 cycles (the step time ``T``). Core ``c`` is on rail
``c / 8``.

Ports
-----

===========  ====  ===========================  ==========================================================
Port         Dir   Width or modport             Description
===========  ====  ===========================  ==========================================================
``clk``      in    1                            clock
``rst_n``    in    1                            synchronous reset, active low
``cfg``      in    ``msk_cfg_if.rail``          ``rm_enable``, ``rm_apply``, ``rm_coef``, ``rm_horizon``, ``op_vmin``
``est``      in    ``msk_est_if.consumer``      ``rail_current``, the committed bank
``opstate``  in    ``msk_opstate_if.consumer``  ``vforce`` per rail, ``ceiling`` per core
``rail``     out   ``msk_railstate_if.model``   ``valid``, ``voltage``, ``droop``, ``margin``, ``apply_pending``
``status``   out   ``msk_status_if.rail``       ``rm_overflow_set``
===========  ====  ===========================  ==========================================================

Formats
-------

==========================  ==============  ==========================================
Quantity                    Format          LSB
==========================  ==============  ==========================================
state voltage ``v``         signed 32 bits  2^-12 rail code (25 uV / 4096)
state current ``i``         signed 32 bits  2^-20 A
coefficient                 signed Q11.20   value = register / 2^20, in state units
load current ``I``          unsigned 27     2^-16 A (``est.rail_current``)
set point ``V``             unsigned 16     1 rail code, 25 uV (``opstate.vforce``)
horizon ``H``               unsigned 8      one step (``cfg.rm_horizon``)
``voltage``                 unsigned 16     1 rail code
``droop``, ``margin``       signed 17       1 rail code, two's complement (``vdiff_t``)
==========================  ==============  ==========================================

The 12 guard bits of the state voltage keep the rounding of each step far
below the output bit, because a lightly damped rail amplifies it by several
hundred.

Step schedule
-------------

A 3-bit frame counter ``f`` is 0 in the first cycle after reset and counts up
by one every cycle, wrapping from 7 to 0. Rail ``r`` takes step ``k`` in the
cycle ``t`` in which ``f = r``. Frames that name no rail (2 to 7 in the small
build) do nothing. Everything a step uses is sampled in cycle ``t``:

- ``I[k] = est.rail_current[r]`` and ``V[k] = opstate.vforce[r]``,
- ``opstate.ceiling`` of the eight cores of rail ``r`` and ``cfg.op_vmin``,
- ``cfg.rm_horizon`` and ``cfg.rm_enable``,
- the active coefficients of rail ``r``.

``I[k]`` and ``V[k]`` are also stored, and the next step of the rail uses them
as ``I[k-1]`` and ``V[k-1]``. ``V`` is the modelled regulator output, which
ramps during a slew, and ``I`` is the committed estimate, which is held
between windows.

Update
------

The inputs of step ``k``, in state units, are::

   uI = I[k-1] << 4
   uV = V[k-1] << 12
   uD = (V[k] - V[k-1]) << 12        (signed)

With the ten coefficients of the rail, the new state is::

   v[k] = sat32(floor((A11 v[k-1] + A12 i[k-1] + B1 uI + C1 uV + D1 uD) / 2^20))
   i[k] = sat32(floor((A21 v[k-1] + A22 i[k-1] + B2 uI + C2 uV + D2 uD) / 2^20))

The five products are summed exactly, in 65 bits, before the one floor, which
is an arithmetic shift right by 20. ``sat32`` clamps to the range
-2^31 to 2^31 - 1. The state never wraps.

Outputs
-------

From the new state and the state before it::

   voltage = clamp(v[k] >> 12, 0, 65535)
   s       = v[k] - v[k-1]
   v_ext   = v[k] + H s
   droop   = clamp(((V[k] << 12) - v_ext) >> 12, -65536, 65535)
   margin  = clamp((v_ext >> 12) - 200 op_vmin[m], -65536, 65535)

Every shift is arithmetic (floor), and ``s`` and ``v_ext`` are exact (33 and
42 bits). ``m`` is the highest ``opstate.ceiling`` among the eight cores of the
rail, and ``op_vmin[m]`` is its minimum regulator code (5 mV, so 200 rail
codes per code). A positive droop is a voltage below the set point, and a
negative margin is a voltage below the table voltage of the rail's fastest
core. Because ``s`` is the change over the last step, ``H s`` extrapolates
the voltage ``H`` steps ahead from the present capacitor current.

All three outputs of rail ``r`` change in the same cycle, and ``rail.valid[r]``
is high for exactly that cycle. They hold their values until the next step of
the rail.

Timing
------

A step sampled in cycle ``t`` writes the rail's state at the end of cycle
``t+5``, so the feedback closes in 6 of the 8 cycles. The outputs change, and
``rail.valid[r]`` is high, in cycle ``t+11``. This delay is fixed. In steady
operation ``rail.valid[r]`` is therefore high in the cycles in which
``f = (r + 3) mod 8``, once every 8 cycles.

=====  ============================================================
Cycle  Work
=====  ============================================================
t      select rail ``r``, sample, ``V[k] - V[k-1]``
t+1    partial products (at most 18 x 18), first level of the ceiling maximum
t+2    carry-save tree of each sum, second level of the ceiling maximum
t+3    low half of the final add, third level of the ceiling maximum
t+4    high half of the final add
t+5    floor, saturation, enable, state written
t+6    slope ``s``, voltage clamp
t+7    partial products of ``H s``
t+8    carry-save trees of the droop and margin
t+9    final adds of the droop and margin
t+10   shift and clamp into the output registers
t+11   ``rail.valid[r]`` high, outputs changed
=====  ============================================================

Coefficients
------------

``cfg.rm_coef`` is the shadow set that software writes, ten coefficients per
rail in the order A11, A12, A21, A22, B1, B2, C1, C2, D1, D2. The model steps
with its own active set, which is all zero after reset.

``cfg.rm_apply`` high in cycle ``a`` sets ``rail.apply_pending`` from cycle
``a+1``. In the first cycle ``u`` after ``a`` in which ``f = 0`` and
``apply_pending`` is high, the shadow set of every rail, as it stands in cycle
``u``, is copied into the active set at the end of cycle ``u``, and
``apply_pending`` is low from cycle ``u+1``. If ``cfg.rm_apply`` is high in
cycle ``u`` itself, ``apply_pending`` stays high and a second copy follows at
the next ``f = 0``.

A step takes its coefficients in its sample cycle, so no step ever mixes two
sets. The step of rail 0 sampled in cycle ``u`` still uses the old set. The
new set is first used by the steps of rails 1 and up sampled in cycles
``u+1`` to ``u+7``, and by rail 0 in cycle ``u+8``.

Enable
------

``cfg.rm_enable`` is sampled with each step. While it is 0, the step sets::

   v[k] = V[k] << 12
   i[k] = 0

and the outputs follow from that state by the formulas above. The stored
samples are updated as usual, so the first enabled step starts from the state
and samples of the disabled step before it.

Because the disabled state carries no inductor current, set ``ENABLE`` while
the rail's estimated current is zero, or the model rings from the step in
its load for tens of microseconds before it follows the circuit within 1 mV.
Set ``ENABLE`` only after ``APPLY_PENDING`` reads 0 following the first
``APPLY``, because until then the active coefficient set is all zero.

Overflow
--------

A step that clamps ``v[k]`` or ``i[k]`` raises ``status.rm_overflow_set[r]``
for one cycle, the cycle ``t+11`` in which ``rail.valid[r]`` is high. The
register block keeps it in the sticky ``RM_OVERFLOW.RAIL[r]`` bit with the
``RM_OVERFLOW`` interrupt. A disabled step never clamps.

Reset
-----

Reset sets the frame counter to 0, the state ``v`` and ``i`` of every rail to
0, the stored samples ``I[k-1]`` and ``V[k-1]`` to 0, the active coefficients
to 0, ``apply_pending`` low and every output to 0, with no valid or overflow
pulse. The first step of a rail after reset therefore sees a set point that
changes from 0 to ``V[0]``. Counting the first cycle after reset as cycle 0,
the first valid pulse of rail ``r`` comes in cycle ``r + 11``. A step sampled
while ``rst_n`` is low is dropped.

The pipeline registers between the sample and the outputs are not reset.
Each stage carries a valid bit that is reset, and the state and outputs are
only written from a stage whose valid bit is set, which happens only after
that stage's registers have been written.

Computing the coefficients
--------------------------

With the state ``x = (v, i)`` in volts and amperes, the circuit is::

   dx/dt = Ac x + bI I + bV V_set

   Ac = | 0      1/C  |     bI = | -1/C |     bV = |  0  |
        | -1/L  -R/L  |          |  0   |          | 1/L |

Over one step (``T = 8`` cycles, 17.78 ns at 450 MHz) the load is held at
``I[k-1]`` and the set point ramps linearly from ``V[k-1]`` to ``V[k]``. The
exact solution is::

   x[k] = Phi x[k-1] + G bI I[k-1] + G bV V[k-1] + F bV (V[k] - V[k-1])

   Phi = exp(Ac T)
   G   = integral from 0 to T of exp(Ac s) ds
   F   = (1/T) integral from 0 to T of exp(Ac s) (T - s) ds

``G`` gives the zero-order-hold terms and ``F`` the first-order-hold term of
the ramp. You can get all three from one matrix exponential of a 5 x 5 block
matrix, whose last column drives the ramp::

   M = | Ac T   bI T   bV T   0 |
       | 0      0      0      0 |
       | 0      0      0      1 |
       | 0      0      0      0 |

   E = exp(M),  Phi = E[0:2, 0:2],  G bI = E[0:2, 2],  G bV = E[0:2, 3],  F bV = E[0:2, 4]

The state units are ``qv = 25 uV / 4096`` for voltage and ``qi = 2^-20 A`` for
current, so ``qi / qv = 156.25 A/V``. With ``g = G bI``, ``h = G bV`` and
``d = F bV``, the coefficients are::

   A11 = Phi11              A12 = Phi12 qi / qv
   A21 = Phi21 qv / qi      A22 = Phi22
   B1  = g1 qi / qv         B2  = g2
   C1  = h1                 C2  = h2 qv / qi
   D1  = d1                 D2  = d2 qv / qi

Each register holds ``round(coefficient x 2^20)``, which must lie in
-2^31 to 2^31 - 1. B1 is negative, because the load discharges the
capacitor.

Registers
---------

The addresses and reset values are in the register tables of
``doc/interface.rst``.

========================  ==================  =================================================
Register                  Field               Use
========================  ==================  =================================================
``RM_<term>[r]``          COEF                shadow coefficient, reads return the shadow
``RM_HORIZON``            STEPS               ``H``, sampled with each step
``RM_CTRL``               ENABLE              ``cfg.rm_enable``, sampled with each step
``RM_CTRL``               APPLY               write 1 to pulse ``cfg.rm_apply``
``RM_CTRL``               APPLY_PENDING       ``rail.apply_pending``
``RM_OVERFLOW``           RAIL                sticky, set by ``status.rm_overflow_set``
``RAIL_VMODEL[r]``        VOLTAGE             ``rail.voltage[r]``
``RAIL_VDROOP[r]``        DROOP               ``rail.droop[r]``, sign-extended to 32 bits
``RAIL_MARGIN[r]``        MARGIN              ``rail.margin[r]``, sign-extended to 32 bits
========================  ==================  =================================================

Assertions
----------

The bound checker ``msk_rail_model_chk`` asserts that ``rail.valid[r]``
pulses exactly once in every 8 cycles after the first, that the outputs of a
rail hold between its valid pulses, that an overflow pulse comes only with
the rail's valid pulse and a state ``v`` or ``i`` at a limit of the signed
32-bit range, that a step's coefficients are the active set of its sample
cycle and the active set changes only at a copy, and that ``apply_pending``
clears at the copy.

xt_codegen
==========

The code unit has two modules. ``xt_codegen_gen`` is a Fibonacci LFSR that
produces two chips of the code per cycle and reloads its initial state at the
code length ``L``. Every consumer instantiates its own generators. The jump
engine ``xt_codegen_jump`` is shared by three clients. It takes a code
configuration and a phase, reduces the phase modulo ``L`` and returns the LFSR
register at that phase, which a client loads into a generator.

Both modules follow the recurrence of the interface specification (section
"Code generation"). The register content at phase ``m`` is the window
``a(m) .. a(m+D-1)`` of the unwrapped LFSR sequence, with ``a(m+i)`` in bit
``i``. Bits ``D`` to 24 are zero. Near the end of the code the window holds
chips past ``L``, which the generator never outputs because it reloads the
initial state at the wrap.

Configuration
-------------

Both modules take the 80-bit code configuration of ``xt_defs.vh``
(``XT_CODE_TAPS``, ``XT_CODE_DEGREE``, ``XT_CODE_INIT``, ``XT_CODE_LENGTH``).
The degree must be 5 to 25, ``g_D`` must be set and ``L`` must be 1 to
``2^25-1``. Taps and initial-state bits at or above ``D`` are ignored. The
result for a configuration outside these ranges is undefined, but neither
module hangs.

Generator
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous reset, active low
   * - ``cfg``
     - in
     - 80
     - Code configuration, sampled when ``load`` is high
   * - ``load``
     - in
     - 1
     - Load ``load_state`` and ``load_phase``
   * - ``load_state``
     - in
     - 25
     - Register content at ``load_phase``, bit ``i`` = ``a(load_phase+i)``
   * - ``load_phase``
     - in
     - 25
     - Phase of the loaded state, 0 to ``L-1``
   * - ``adv``
     - in
     - 2
     - Advance 0, 1 or 2 chips this cycle (3 acts as 2)
   * - ``chip``
     - out
     - 2
     - ``chip[0]`` = ``c(phase)``, ``chip[1]`` = ``c(phase+1)``, registered
   * - ``phase``
     - out
     - 25
     - Current phase, 0 to ``L-1``, registered

After a cycle with ``load`` high, ``phase`` equals ``load_phase`` and
``chip`` shows the two chips at that phase. In a cycle with ``load`` low, the
generator advances by ``adv`` chips and the outputs show the new phase in the
next cycle. When ``load`` and ``adv`` are both set, ``load`` wins. The
generator keeps the configuration that it sampled at ``load``, so you can
change ``cfg`` at any time without a reload. Bits of ``load_state`` at or
above ``D`` are ignored.

The phase counts ``0 .. L-1`` and the code is ``c(n) = a(n mod L)``. An
advance that passes ``L-1`` reloads the initial state, also when the wrap
falls between the two chips of one cycle, and for any ``L`` from 1 up,
including lengths below the degree. ``chip[1]`` at phase ``L-1`` is
``a(0)``. Before the first load after reset the outputs are zero and
meaningless.

Timing
~~~~~~

The two feedback bits of a cycle are computed in parallel from the register,
each a masked parity of 25 bits, so a double step is a few XOR levels. The
wrap decision uses two flags, phase at ``L-1`` and phase at ``L-2``, that are
registered with the phase. Their next values come from comparisons of the
current phase with ``L-3`` and ``L-4``, which are held in registers, so no
compare follows the phase adder. The load path holds a decrement and a
compare of ``load_phase`` against ``L``.

Jump engine
-----------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous reset, active low
   * - ``s_jreq_valid``
     - in
     - 3
     - Request of client 0 (tracker), 1 (verifier), 2 (fold)
   * - ``s_jreq_ready``
     - out
     - 3
     - Grant, at most one bit set, a function of ``s_jreq_valid``
   * - ``s_jreq_cfg``
     - in
     - 240
     - Code configuration of client ``i`` at ``[80i+79:80i]``
   * - ``s_jreq_phase``
     - in
     - 75
     - Phase of client ``i`` at ``[25i+24:25i]``, any 25-bit value
   * - ``m_jresp_valid``
     - out
     - 3
     - One-cycle pulse to the client that asked
   * - ``m_jresp_state``
     - out
     - 25
     - Register content at ``m``, bit ``i`` = ``a(m+i)``, zero from bit ``D``
   * - ``m_jresp_phase``
     - out
     - 25
     - ``m`` = phase modulo ``L``

A client holds ``valid``, its configuration and its phase until ``ready``,
and has at most one request outstanding. A request is granted in a cycle in
which ``valid`` and ``ready`` are high. When several clients ask in the same
cycle, the lowest index wins (tracker, then verifier, then fold). The
response pulses on ``m_jresp_valid`` exactly once per grant, and
``m_jresp_state`` and ``m_jresp_phase`` hold their values until the next
response. ``ready`` is combinational from ``valid``.

Operation
~~~~~~~~~

The engine has two stations, so it works on two requests at once.

The front station reduces the phase by restoring shift and subtract, one
26-bit subtraction per cycle. It aligns ``L`` under the most significant bit
of the phase first, so a phase of ``n`` bits takes ``n - bits(L) + 1``
cycles, and none when the phase has fewer bits than ``L``. In the same cycles
it builds the tables of the configuration: the rows ``x^(2i) mod P(x)`` for
``i`` = 0 to 24, where ``P(x) = x^D + g_1 x^(D-1) + ... + g_D`` is the
characteristic polynomial, and the chips ``a(0) .. a(48)``. The build takes
13 cycles and is skipped when the taps, degree and initial state equal those
of the previous request. The tables are kept for that comparison.

The back station raises ``x`` to the reduced phase ``m`` modulo ``P(x)``
with the squaring rows, two exponent bits per cycle from bit ``bits(L)-1``
down, and then forms every state bit as ``a(m+k) = XOR over i of c_i a(k+i)``,
where ``x^m mod P(x) = sum of c_i x^i``.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

Counted from the cycle of the grant to the cycle of the response pulse, a
request that finds the back station free takes ``4 + R + E`` cycles, where
``R`` is the larger of the reduction cycles plus one and 14 when the tables
are rebuilt (at least 1), and ``E = floor((bits(L) - 1)/2) + 1`` is the
number of exponent cycles, at most 13. A request may also wait for the back
station to finish the previous one. The latency is at most 31 cycles for any
configuration and phase, below the 64 cycles that clients may assume.

A new request is granted when the front station is empty or hands its request
on in the same cycle, so the engine takes one request every ``max(R + 2, E +
1)`` cycles. With the default code (``bits(L)`` = 17, ``E`` = 9) and
unchanged configuration, that is one request every 10 cycles, and a client's
round trip is 14 cycles plus its own turnaround. A fold of ``F`` = 32
segments with this code needs about 32 times 16 cycles, 512 cycles, well
below the shortest frame of 1,024 cycles during which it must be prepared.
The measured figures are printed by the unit tests.

Verification
------------

The tests in ``dv/unit/codegen`` compare both modules with the LFSR of the
``galois`` package. The feedback polynomial of ``galois.FLFSR`` is
``1 + g_1 x + ... + g_D x^D``, and its state vector is ``a(D-1) .. a(0)``.
The model checks this mapping on the default code against the recurrence. For
codes too long to step, it takes the state at ``m`` from ``x^m`` modulo the
characteristic polynomial that ``galois`` reports.

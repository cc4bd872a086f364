Interface specification
=======================

xt is a long-code acquisition and tracking block for inter-satellite ranging
links. It runs on one clock, ``clk``, with one synchronous active-low reset,
``rst_n``. This page specifies what you see at the ports and registers, and
the internal conventions that every unit shares. The arithmetic of each unit
is given in the unit pages under ``doc/units``. The shared widths, fields and
encodings are in ``rtl/include/xt_defs.vh``, and software sees the registers
through ``sw/xt_regs.h``.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 533 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_sample_tvalid``
     - in
     - 1
     - Sample beat valid
   * - ``s_axis_sample_tready``
     - out
     - 1
     - High whenever the block is out of reset
   * - ``s_axis_sample_tdata``
     - in
     - 16
     - ``[7:0]`` I, ``[15:8]`` Q, two's complement
   * - ``s_axis_sample_tuser``
     - in
     - 4
     - ``[2:0]`` link number, ``[3]`` slot active
   * - ``s_axis_sample_tlast``
     - in
     - 1
     - Last sample of a slot
   * - ``s_axil_awvalid``, ``awready``, ``awaddr[11:0]``, ``awprot[2:0]``
     - in/out
     - 
     - AXI4-Lite write address
   * - ``s_axil_wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``
     - in/out
     - 
     - AXI4-Lite write data
   * - ``s_axil_bvalid``, ``bready``, ``bresp[1:0]``
     - out/in
     - 
     - AXI4-Lite write response
   * - ``s_axil_arvalid``, ``arready``, ``araddr[11:0]``, ``arprot[2:0]``
     - in/out
     - 
     - AXI4-Lite read address
   * - ``s_axil_rvalid``, ``rready``, ``rdata[31:0]``, ``rresp[1:0]``
     - out/in
     - 
     - AXI4-Lite read data
   * - ``m_axis_meas_tvalid``
     - out
     - 1
     - Record beat valid
   * - ``m_axis_meas_tready``
     - in
     - 1
     - Record beat ready
   * - ``m_axis_meas_tdata``
     - out
     - 64
     - Record beat
   * - ``m_axis_meas_tlast``
     - out
     - 1
     - Last beat of a record
   * - ``time_strobe``
     - in
     - 1
     - One-cycle pulse that latches a measurement of every tracked link
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled source is pending

Reset
-----

There is one clock domain and one reset. Hold ``rst_n`` low for at least one
rising edge of ``clk``; the block needs no other reset sequence and no
initial register values. While ``rst_n`` is low every ready
and valid output is low (``s_axis_sample_tready``, ``awready``, ``wready``,
``bvalid``, ``arready``, ``rvalid``, ``m_axis_meas_tvalid``) and ``irq`` is
low. Reset clears every register to the value in the register map, empties
the job queue and the record FIFO, releases every bank, zeroes the sample
counter and aborts any capture, search or verification without a record. The
contents of the shared SRAM are not cleared and are never read before they
are written again. In the first cycle after ``rst_n`` rises every port may
accept a transfer.

Sample stream
-------------

The sample stream is continuous ADC time. Every accepted beat, inside or
outside a slot, advances the 48-bit sample counter by one, and the counter
value of a beat is its sample time. ``s_axis_sample_tready`` is high in every
cycle out of reset, so a beat is accepted in every cycle in which
``tvalid`` is high.

A slot of link ``L`` starts at a beat with ``tuser[3]`` high and link ``L``
when the previous accepted beat had ``tuser[3]`` low, had another link, or
had ``tlast`` high. A slot ends after its beat with ``tlast`` high, or at the
first beat whose ``tuser[3]`` is low or whose link differs. Beats outside a
slot are counted and otherwise ignored.

Requantization
~~~~~~~~~~~~~~

Each 8-bit component ``x`` is reduced to a 4-bit component ``q`` with the
shift ``s`` of register ``REQUANT`` (0 to 4)::

    r = (x + 2^(s-1)) >>> s        (s > 0; arithmetic shift, round half up)
    r = x                          (s = 0)
    q = min(7, max(-7, r))

A component is counted as saturated when ``r`` lies outside ``-7..7``. The
saturation counter counts samples (not components) with at least one
saturated component, inside slots only, and stops at ``2^32-1``. The 4-bit
range is symmetric, so ``-8`` is never produced.

Capture layout
~~~~~~~~~~~~~~

A capture holds ``2*(P+1)*N*K`` consecutive samples of one slot, starting
with the first sample of the slot, where ``P`` is the job's fold factor
(``P = 1`` without folding). The first half is channel 1 and the second
half channel 2. Sample ``s`` of the capture (``s = 0`` at the capture start)
has channel ``c``, phase ``i``, position ``m`` and block ``b``::

    c = s / ((P+1)*N*K)                 0 = channel 1, 1 = channel 2
    i = s mod K
    m = (s mod ((P+1)*N*K)) / K         0 .. (P+1)*N - 1
    b = m / N                           0 .. P

Each channel and phase holds ``P+1`` blocks of ``N`` positions. The blocks
alternate between the lanes, even blocks in lane 0 and odd blocks in lane 1,
so any two consecutive blocks, and with them the two samples of every engine
beat, lie in different banks. Two blocks ``2j`` and ``2j+1`` share their lane
word addresses. Four samples share a word::

    lane    = b & 1
    address = CAPTURE_BASE + c*0x1000 + (b >> 1)*(N*K/4) + i*(N/4) + (m mod N)/4
    byte    = m mod 4          (bits 8*byte+7 .. 8*byte)
    byte    = {Q[3:0], I[3:0]}

Channel 1 is in bank 0 of each lane and channel 2 in bank 1, at every legal
N, K and P, so the banks of channel 1 can change owner while channel 2 is
still being captured. The limits of a job (``K*P`` at most 4 and ``N*K*P`` at
most 16,384) keep a channel within its bank: lane 0 holds
``ceil((P+1)/2)*N*K/4`` words of each channel and lane 1
``floor((P+1)/2)*N*K/4``, which is at most 3,072 and 2,048 words at
``P = 4`` and at most 4,096 at ``P`` of 1 or 2. At ``P = 1`` block 0 is lane 0 and block 1 lane 1,
which is the layout of earlier releases.

The sample's capture time ``t = (c*(P+1)*N + m)*K + i`` equals ``s``, the
number of samples after the capture start. The capture timestamp is the
sample time of sample 0.

A job with excision has its capture cleaned and written back in this layout
before the search reads it (see the xt_excise page).

Shared memory
-------------

The shared memory has 28 banks of 4,096 words of 32 bits, split into two
lanes of 14 banks. A client addresses a word with a 17-bit address: bit 16
selects the lane and bits 15..0 are the lane word address (0 to 57,343). The
bank is ``14*lane + address[15:12]`` and the row is ``address[11:0]``.

Regions
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Buffer
     - Lane word addresses
     - Banks per lane
     - Contents
   * - capture
     - ``0x0000``-``0x1FFF``
     - 0-1
     - ``(P+1)*N*K/2`` words, see "Capture layout"
   * - spectra
     - ``0x2000``-``0x9FFF``
     - 2-9
     - X for each channel and phase
   * - replica
     - ``0xA000``-``0xDFFF``
     - 10-13
     - H slots

A spectrum occupies ``N`` words in each lane. Bin ``k`` of a ``2N``-point
spectrum is in lane ``k >= N`` at offset ``k mod N``. The spectrum of
channel ``c`` and phase ``i`` starts at::

    X(c, i) = 0x2000 + i*(0x8000 >> log2K) + c*(0x4000 >> log2K)

so every channel and phase lies in its own banks, and all K phases of one
bin can be read in the same cycle. A replica slot ``s`` starts at
``0xE000 - (s+1)*max(N, 4096)``, so every slot is bank-aligned. When the
``S`` replica spectra of a job fit above the spectra that its ``K`` uses
(``0xE000 - S*max(N,4096) >= X(1, K-1) + N`` rounded up to a bank), they are
computed once per activation and kept for every bin. Otherwise slots 0 and 1
are used in turn.

Ports, channels and ownership
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ownership belongs to a memory port. Every bank has one owner register naming
a port, and the sequencer writes them. Ownership moves at frame boundaries
only.

.. list-table::
   :header-rows: 1

   * - Port code
     - Port
     - Channels
   * - 0
     - none
     - 
   * - 1
     - ingress write
     - 0
   * - 2
     - wipe read
     - 1, 2
   * - 3
     - engine-output write
     - 3, 4
   * - 4
     - product read
     - 5-14 (X phase ``i`` lane ``l`` on ``5+2i+l``, H lane ``l`` on ``13+l``)
   * - 5
     - tracker read
     - 15

While a capture is cleaned by excision, xt_excise shares two of these ports
with idle units: its pack pass writes the cleaned capture words on channel 0
of the ingress write port, and its scan, inverse and pack reads use
channels 5 to 9 of the product read port. The engine-output write port also
writes the excision spectra and time frames.

Each channel has a request, a write enable, a 17-bit address and 32-bit write
data. Read data returns exactly three cycles after the request. An access to
a bank whose owner is not the channel's port is blocked: a write does not
change the bank, a read returns zero, the port's bit in the sticky bank error
register is set, and the sequencer ends the job that made the access with the
error state. Two channels of different ports can never reach the same bank
in one cycle without one of them being blocked, because a bank has one
owner. Two channels of the same port that address the same bank in one cycle
are a conflict: the lower channel number is served, and the other is blocked
and reported as above.

Frame stream
------------

Inside the search datapath a frame of ``M`` points moves at two complex
samples per cycle, from its first beat to its last, with no backpressure.
Gaps between frames are allowed, never inside one. A frame source starts
when the sequencer pulses its ``go``, and its first beat leaves exactly
``XT_GO_LATENCY`` (16) cycles later, so frames issued ``M/2`` cycles apart
are back to back.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``valid``
     - 1
     - Beat valid
   * - ``first``, ``last``
     - 1
     - First and last beat of the frame
   * - ``data0``, ``data1``
     - 32
     - Two complex samples, ``[31:16]`` real, ``[15:0]`` imaginary, 16-bit
       two's complement
   * - ``desc``
     - 128
     - Frame descriptor, valid with ``first``
   * - ``exp``
     - 8
     - Signed block exponent of the frame, valid on every beat
   * - ``index``
     - 13
     - Engine output only: bin or lag ``k`` of ``data0``

At the engine input, beat ``t`` carries points ``t`` and ``t + M/2`` in
natural order. At the engine output, each beat carries points ``k`` and
``k + M/2`` for the ``k`` on ``index``, and the order of the beats is the
engine's own. A frame's value is ``data * 2^exp``.

Frame descriptor
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Description
   * - kind
     - 1:0
     - 0 X (wiped capture), 1 H (folded replica), 2 Y (fused product),
       3 E (excision frame, see the xt_excise page)
   * - chan
     - 2
     - Channel, 0 or 1
   * - phase
     - 4:3
     - Polyphase phase ``i``
   * - log2n
     - 8:5
     - ``log2 N``; the frame has ``2N`` points
   * - log2k
     - 10:9
     - ``log2 K``
   * - inverse
     - 11
     - The engine conjugates input and output
   * - step
     - 27:12
     - Code step index ``s``
   * - bin
     - 35:28
     - Signed bin index
   * - wbase
     - 51:36
     - Lane word address where an X or H result is written
   * - hbase
     - 67:52
     - Replica slot read by a Y frame
   * - code_base
     - 92:68
     - Replica base phase ``p`` of an H frame, chips
   * - fcw
     - 124:93
     - Carrier NCO word of the bin, cycles per sample times ``2^32``
   * - tag
     - 127:125
     - Sequencer tag, returned unchanged

Code generation
---------------

A code of degree ``D`` has taps ``g_1 .. g_D`` with ``g_D = 1``, an initial
state and a length ``L``. The chip sequence ``a(n)`` follows the Fibonacci
recurrence::

    a(n) = a(0 .. D-1) from the initial state, bit n of CODE_INIT
    a(n) = XOR over t = 1..D with g_t = 1 of a(n - t)      (n >= D)

and the code is ``c(n) = a(n mod L)``, so the register reloads its initial
state after ``L`` chips whether or not ``L`` is the LFSR period. Chip value
0 maps to +1 and chip value 1 to -1. ``CODE_TAPS`` bit ``t-1`` holds ``g_t``.
The default code has ``D = 17``, taps at 3 and 17 (``1 + X^3 + X^17``),
``L = 131,071`` and a 5 MHz chip rate.

Register map
------------

The register port is AXI4-Lite with 32-bit data and a 12-bit byte address.
Registers are 32 bits wide and word aligned. ``wstrb`` must be ``4'hF``. A
write to a listed register with another strobe is answered OKAY and
ignored. A read or write of an address that no table below lists answers
SLVERR, whatever the write strobe, and the write changes nothing. Reserved
bits read as zero. ``awprot`` and ``arprot`` are ignored, and so are address
bits ``[1:0]``.

.. list-table:: Access types
   :header-rows: 1

   * - Access
     - Read
     - Write
   * - RO
     - Current value
     - Answered OKAY, ignored
   * - RW
     - Last value written, reserved bits zero
     - Sets the register
   * - W1C
     - Pending bits
     - Each 1 clears its bit
   * - RC
     - Count
     - Any value clears the count
   * - WO
     - Zero
     - Issues the command

The write and read channels are independent, and the slave holds one
request of each. A write takes effect in the cycle after the later of its
address and data handshakes, and a read samples the registers in the cycle
after its address handshake. When a read and a write are accepted in the
same cycle (the read's address handshake in the same cycle as the write's
later handshake), the write takes effect first and the read returns the
written value, whatever the address. Each channel answers in request order,
and the write and read responses are independent of each other. A register
that is updated by the block in the cycle in which a write takes effect
behaves as follows: a W1C bit whose source fires stays set, and an RC
counter whose event arrives becomes 1.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x58540105
     - ``[31:16]`` block identifier 0x5854, ``[15:8]`` major and ``[7:0]``
       minor version (1.5)
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - ``[7:0]`` one bit per link with a job queued or active, ``[8]``
       engine busy
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - One pending bit per interrupt source
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable bit per interrupt source
   * - 0x010
     - ``REQUANT``
     - RW
     - 0
     - ``[2:0]`` shift ``s`` (0 to 4; 5 to 7 act as 4)
   * - 0x014
     - ``SAT_COUNT``
     - RC
     - 0
     - Saturated samples; any write clears it
   * - 0x018
     - ``TIME_LO``
     - RO
     - 0
     - Sample counter ``[31:0]``; reading it latches ``[47:32]`` into
       ``TIME_HI``
   * - 0x01C
     - ``TIME_HI``
     - RO
     - 0
     - ``[15:0]`` latched sample counter ``[47:32]``
   * - 0x020
     - ``BANK_ERROR``
     - W1C
     - 0
     - ``[5:1]`` one sticky bit per memory port code
   * - 0x024
     - ``RECORD_DROPS``
     - RC
     - 0
     - Records dropped because the record FIFO was full
   * - 0x028
     - ``CAPTURE_DROPS``
     - RC
     - 0
     - Captures dropped because the slot ended first
   * - 0x02C
     - ``TRK_DROPS``
     - RC
     - 0
     - Tracker samples dropped because the sample FIFO was full
   * - 0x030
     - ``TRK_OVERLAPS``
     - RC
     - 0
     - Strobes not measured because the previous strobe's pass over the
       eight links was still running (``doc/units/xt_trk.rst``,
       "Measurements")
   * - 0x034
     - ``TRK_CMD``
     - WO
     - 
     - ``[0]`` commit the tracking settings of link ``[6:4]``, ``[1]`` stop
       tracking link ``[6:4]``
   * - 0x038
     - ``TRK_TRACKED``
     - RO
     - 0
     - ``[7:0]`` one bit per link in tracking state 1, 2 or 3

.. list-table:: Code configuration, link ``L`` at ``0x100 + 0x10*L``
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x0
     - ``CODE_TAPS``
     - RW
     - 0x00010004
     - ``[24:0]`` bit ``t-1`` holds ``g_t``
   * - +0x4
     - ``CODE_DEGREE``
     - RW
     - 17
     - ``[4:0]`` degree ``D``, 5 to 25
   * - +0x8
     - ``CODE_INIT``
     - RW
     - 0x1FFFF
     - ``[24:0]`` bit ``n`` holds ``a(n)`` for ``n < D``
   * - +0xC
     - ``CODE_LENGTH``
     - RW
     - 131071
     - ``[24:0]`` code length ``L``, 1 to ``2^25-1``

A job copies the code configuration of its link when it is submitted, so a
later write affects only later jobs.

Acquisition serves codes of at least ``max(F + 2, 5) * N`` chips, for every
K and P, whose register sequence from ``CODE_INIT`` does not repeat within
L chips, directly or inverted. A primitive polynomial with a nonzero
``CODE_INIT`` and L up to ``2^D - 1`` meets the second condition. A cell
of the search (``doc/units/xt_seq.rst``, "Search grid") compares the F
segments of its replica, which start at the replica base ``p``, with the
capture. When the true phase lies in the cell's code step, the capture
starts at most N chips before ``p`` and ends at most ``(F + 1) * N`` chips
after it (``4 * N`` for F of 1 and 2), so over such a code no code phase
appears twice in that cell. A job on another code is accepted and searched
in the same way. On a shorter code the true phase can give peaks at
positions that do not agree modulo N, and the job can end not found
(state 4) at any SNR. On a code that repeats within L the job can also be
detected at a repeat of the true phase, which the time-domain metric, a sum
of magnitudes, cannot tell from the true phase.

.. list-table:: Job submission, shadow registers
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x200
     - ``JOB_CTRL``
     - ``[2:0]`` link, ``[7:4]`` ``log2 N``, ``[13:8]`` F, ``[17:16]``
       ``log2 K``, ``[22:20]`` Nth, ``[24]`` hand off to tracking, ``[26:25]``
       ``log2 P``, the fold factor of the input (0 to 2), ``[27]``
       reserved for code-Doppler compensation, stored but without effect in
       this version (write 0)
   * - 0x204
     - ``JOB_STEP``
     - ``[24:0]`` code step, chips
   * - 0x208
     - ``JOB_WIN_START``
     - ``[24:0]`` code phase of the window start at ``JOB_REF_TIME``, chips
   * - 0x20C
     - ``JOB_WIN_SPAN``
     - ``[24:0]`` window span, chips, 1 to L
   * - 0x210
     - ``JOB_REF_TIME_LO``
     - ``[31:0]`` reference sample time
   * - 0x214
     - ``JOB_REF_TIME_HI``
     - ``[15:0]`` reference sample time ``[47:32]``
   * - 0x218
     - ``JOB_CENTER_FCW``
     - Carrier NCO word of the predicted bin
   * - 0x21C
     - ``JOB_STEP_FCW``
     - Carrier NCO word of one Doppler step
   * - 0x220
     - ``JOB_BINS``
     - ``[7:0]`` number of bins, 1 to 255
   * - 0x224
     - ``JOB_EXCL``
     - ``[13:0]`` exclusion half-width, samples of the correlation
   * - 0x228
     - ``JOB_PEAK_THR``
     - ``[15:0]`` peak-to-mean threshold, unsigned, 8 fraction bits
   * - 0x22C
     - ``JOB_CONF_THR``
     - Confirmation threshold of the time-domain metric
   * - 0x230
     - ``JOB_BUDGET``
     - Cycle budget of one activation, 0 for none
   * - 0x234
     - ``JOB_CMD``
     - WO: ``[0]`` submit, ``[1]`` abort the job of link ``[6:4]``
   * - 0x238
     - ``JOB_RESULT``
     - RO: ``[0]`` accepted, ``[1]`` rejected, ``[7:4]`` reason bits 3..0,
       ``[8]`` a submission has been answered, ``[9]`` reason bit 4
   * - 0x23C
     - ``JOB_EXCISE``
     - ``[0]`` clean the capture by excision, ``[15:8]`` threshold factor
       ``thr``, unsigned with 4 fraction bits, at least 0x40 (4.0) when
       ``[0]`` is set

The shadow registers are RW with reset value 0, and they are copied into the
job when ``JOB_CMD[0]`` is written. The answer appears in ``JOB_RESULT``
before any later register access completes. The submission clears
``JOB_RESULT``, and until the answer every ready of the register port is low
(at most five cycles). An accepted job reads reason 0. Every job gives
exactly one result, so an abort of a link whose job has already ended or is
already being aborted, such as a repeated abort, is ignored.

.. list-table:: Result, link ``L`` at ``0x400 + 0x20*L`` (RO)
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - +0x00
     - ``RES_STATE``
     - ``[2:0]`` job state, ``[10:8]`` Ns, ``[23:16]`` segment ``j``, signed,
       ``[31:28]`` reason bits 3..0 of state 7, ``[27]`` reason bit 4
   * - +0x04
     - ``RES_CHIPS``
     - ``[24:0]`` code phase at the capture timestamp, whole chips
   * - +0x08
     - ``RES_FRAC``
     - ``[7:0]`` code phase fraction, 1/256 chip
   * - +0x0C
     - ``RES_FCW``
     - Carrier NCO word of the detected bin
   * - +0x10
     - ``RES_BIN``
     - ``[7:0]`` signed bin index
   * - +0x14
     - ``RES_TIME_LO``
     - Capture timestamp ``[31:0]``
   * - +0x18
     - ``RES_TIME_HI``
     - ``[15:0]`` capture timestamp ``[47:32]``
   * - +0x1C
     - ``RES_CYCLES``
     - Cycles from activation to the result

.. list-table:: Excision result, link ``L`` at ``0x500 + 0x4*L`` (RO)
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - +0x0
     - ``RES_EXCISE``
     - ``[0]`` the capture of the last result was cleaned, ``[12:8]``
       requantization shift of the cleaned capture, ``[30:16]`` largest
       number of bins zeroed in one frame

``RES_EXCISE`` is updated with the other result fields and reads 0 for a
result whose job did not ask for excision.

Job states are 0 idle, 1 queued, 2 active, 3 detected, 4 not found,
5 aborted, 6 error and 7 rejected at activation. A queued job whose link has become tracked by the time it would activate
ends with state 7 and reason 14 in ``RES_STATE[31:28]``, an acquisition
record and interrupt 3. ``RES_STATE[2:0]`` shows the link's current state
while its job is queued or active, and otherwise the state of its last
result. The other fields show the last result of the link, and every
result, including an error, updates them.

.. list-table:: Tracking settings, link ``L`` at ``0x600 + 0x20*L``
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``TRK_PERIODS``
     - RW
     - 0x00020A0A
     - ``[3:0]`` ``t``, the tracking period is ``2^t`` samples (10 to 15;
       smaller values act as 10), ``[11:8]`` ``t_pull``, the pull-in period
       is ``2^t_pull`` samples (8 to 15; smaller values act as 8),
       ``[19:16]`` ``min_shift``, a dump of fewer than ``2^(p - min_shift)``
       samples is left out of the loops, with ``2^p`` samples the period
       that the dump closes
   * - +0x04
     - ``TRK_GAINS``
     - RW
     - 0x12340202
     - ``[3:0]`` ``kd``, ``[11:8]`` ``kp``, ``[19:16]`` ``ki``,
       ``[23:20]`` ``ks``, the floor of the slot-rate gain, which halves
       from 1 in every slot that takes it down to ``2^-ks``, ``[27:24]``
       ``kf``, the FLL gain of the handoff pass, ``[31:28]`` ``kf_live``,
       the gain of the live FLL step once per block outside the gate (0
       takes ``kf``), each a right shift (0 to 15)
   * - +0x08
     - ``TRK_AID``
     - RW
     - 0
     - Aiding ratio, code chip rate over carrier frequency, times ``2^32``
   * - +0x0C
     - ``TRK_PLL_THR``
     - RW
     - 0x1000
     - ``[15:0]`` carrier lock threshold of the magnitude of the phase
       error that opens a block, cycles times ``2^16``
   * - +0x10
     - ``TRK_CN0_THR``
     - RW
     - 0xFFA8FFA0
     - ``[15:0]`` code lock threshold of the C/N0 estimate in track (state
       3), signed, ``[31:16]`` the threshold in the handoff pass and in
       pull-in (states 1 and 2), signed
   * - +0x14
     - ``TRK_LOCK_COUNT``
     - RW
     - 0x3308
     - ``[7:0]`` full dumps in a row that flip code lock, ``[11:8]``
       ``gain_run``, agreeing blocks in a row that set carrier lock,
       ``[15:12]`` ``lose_run``, disagreeing blocks in a row that clear it
       (0 acts as 1 in each field)
   * - +0x18
     - ``TRK_STATUS``
     - RO
     - 0
     - ``[2:0]`` tracking state, ``[4]`` code lock, ``[5]`` carrier lock,
       ``[6]`` coarse, ``[15:8]`` dumps left out of the loops since the
       handoff (stops at 255), ``[31:16]`` C/N0 estimate
   * - +0x1C
     - ``TRK_FREQ_THR``
     - RW
     - 0xF6007482
     - ``[23:0]`` ``FT``, the gate threshold of the magnitude of the
       frequency indicator, cycles per sample times ``2^32`` (29,826 is
       ``1/(4*36,000)``). A shut gate opens below ``FT/2`` and an open one
       shuts at ``FT`` or above. ``[27:24]`` ``n_min``, blocks the
       indicator must have taken before the gate can open, ``[31:28]``
       ``n_floor``, the floor of the indicator gain ``1/n`` (0 acts as 1)

The settings registers are staged. ``TRK_CMD[0]`` copies the staged values
of one link into its committed settings, which the tracker uses: a period
length when a period starts, and the gains, the aiding ratio, ``min_shift``,
the thresholds, the lock counts, ``n_min`` and ``n_floor`` when the loop
processor takes a dump. Which of the two code lock thresholds a full dump
is compared with follows the link's state when the loop processor takes
the dump. The reset values are committed at reset. A read of
a settings register returns the staged value as written, and the range
limits of ``t`` and ``t_pull`` and the fields in which 0 acts as 1 apply to
the committed value only.

The handoff pass runs on periods of ``N*K/4`` samples whatever the
settings, and rejection reason 15 depends on the job alone. A
``min_shift`` of 0 leaves out every dump shorter than its period. The
arithmetic of the loops is in ``doc/units/xt_trk.rst``. Its section
"Thresholds and noise" states how the reset thresholds compare with noise
alone, and within how many dumps a link whose signal disappears loses code
lock at the reset settings.

Rejection reasons
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - 1
     - ``log2 N`` outside 10 to 13
   * - 2
     - F outside 1 to 32
   * - 3
     - ``log2 K`` above 2, or ``K*N`` above 16,384
   * - 4
     - Nth outside 1 to 4
   * - 5
     - the (F, Nth) pair has no coverage
   * - 6
     - code step zero
   * - 7
     - code step larger than the coverage ``C(F, Nth, P)``, which is
       ``C(F, Nth)`` at P = 1
   * - 8
     - Nth = 1 with a peak-to-mean threshold of zero
   * - 9
     - the link already has a queued or active job
   * - 10
     - zero bins
   * - 11
     - window span zero or larger than L
   * - 12
     - code configuration of the link out of range (degree, length)
   * - 13
     - exclusion half-width of N or more
   * - 14
     - the link is tracked (tracking state 1, 2 or 3)
   * - 15
     - a handoff job whose Doppler step is too large for the handoff pass:
       ``JOB_STEP_FCW`` above ``2^(31 - log2 N - log2 K)`` (the step turns
       one pass period of ``N*K/4`` samples by more than 1/8 cycle)
   * - 16
     - excision asked for with ``thr`` below 0x40 (4.0)
   * - 17
     - ``log2 P`` above 2, ``K*P`` above 4, or ``N*K*P`` above 16,384
   * - 18
     - Nth of 3 or 4 with P above 1
   * - 19
     - P above 1 and F of ``2*P`` or less, which leaves no coverage
       ``C(F, Nth, P)``
   * - 20
     - excision with P above 1 where the excision frames of one phase do
       not fit the banks outside the capture
   * - 21
     - reserved for code-Doppler compensation, never reported in this
       version

The lowest failing code is reported. Check 7 is not made when 17, 18 or
19 fails, because the job then has no ``C(F, Nth, P)``
(``doc/units/xt_seq.rst``, "Job submission").

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - acquisition done (detected)
   * - 1
     - window searched, not found
   * - 2
     - job aborted
   * - 3
     - job rejected
   * - 4
     - lock lost (tracking)
   * - 5
     - record dropped
   * - 6
     - bank ownership error
   * - 7
     - capture dropped
   * - 8
     - tracker sample dropped

A source sets its ``IRQ_STATUS`` bit whether or not it is enabled. A job
that ends with the error state sets none of bits 0 to 2, and a bank
ownership error also sets its bit in ``BANK_ERROR``. ``irq``
is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. When a source fires in
the same cycle as a write of 1 clears its bit, the bit stays set.

Records
-------

Records leave on ``m_axis_meas`` as 64-bit beats. A record enters the record
FIFO whole or not at all. When the FIFO has no room for a whole record, the
record is dropped, ``RECORD_DROPS`` counts it and interrupt 5 fires. The FIFO
holds eight records, and a record keeps its place until its last beat has
been accepted. ``tvalid`` stays high from the first beat of a record to its
last, which has ``tlast`` set. Bits that no field names are zero. Every job
result (detected, not found, aborted or error) produces one acquisition
record, in the order of the results.

.. list-table:: Acquisition record (4 beats)
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - ``[63:56]``
     - type, ``0x41``
   * - 0
     - ``[55:53]``
     - link
   * - 0
     - ``[50:48]``
     - job state
   * - 0
     - ``[47:0]``
     - capture timestamp
   * - 1
     - ``[63:32]``
     - carrier NCO word of the bin
   * - 1
     - ``[31:24]``
     - signed bin index
   * - 1
     - ``[18:16]``
     - Ns
   * - 1
     - ``[15:8]``
     - signed segment ``j``
   * - 2
     - ``[63]``
     - the capture was cleaned by excision
   * - 2
     - ``[62:48]``
     - largest number of bins zeroed in one frame
   * - 2
     - ``[44:40]``
     - requantization shift of the cleaned capture
   * - 2
     - ``[32:8]``
     - code phase, whole chips
   * - 2
     - ``[7:0]``
     - code phase fraction, 1/256 chip
   * - 3
     - ``[63:32]``
     - cycles from activation to the result
   * - 3
     - ``[31:0]``
     - time-domain metric of the winning candidate

Every ``time_strobe`` produces one measurement record for each link in
tracking state 2 or 3, in link order. Acquisition and measurement records
share the FIFO in the order in which they are formed.

.. list-table:: Measurement record (4 beats)
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - ``[63:56]``
     - type, ``0x54``
   * - 0
     - ``[55:53]``
     - link
   * - 0
     - ``[52:50]``
     - tracking state
   * - 0
     - ``[49]``
     - overlap: a strobe that arrived after the previous record was formed
       was not measured
   * - 0
     - ``[48]``
     - coarse: the state comes from the handoff pass alone
   * - 0
     - ``[47:0]``
     - strobe time
   * - 1
     - ``[56:32]``
     - code phase, whole chips
   * - 1
     - ``[31:0]``
     - code phase fraction, chips times ``2^32``
   * - 2
     - ``[63:32]``
     - carrier phase, cycles times ``2^32``
   * - 2
     - ``[31:0]``
     - steady carrier frequency word, signed (``pll_int``)
   * - 3
     - ``[63:30]``
     - steady code rate, chips per sample times ``2^32`` (``rate0``)
   * - 3
     - ``[17]``
     - code lock
   * - 3
     - ``[16]``
     - carrier lock
   * - 3
     - ``[15:0]``
     - C/N0 estimate, signed

The code phase of a measurement record is the phase of the received code
at the strobe time, in the same sense as the code phase of an acquisition
result at its capture timestamp.

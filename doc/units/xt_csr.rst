xt_csr
======

xt_csr holds the software-visible registers of xt. It answers the AXI4-Lite
register port, keeps the code configuration of the eight links and the
requantization shift, passes job submissions and aborts to the sequencer
through shadow registers, stores the result of every finished job, formats
an acquisition record for each result and streams it on ``m_axis_meas``
through a record FIFO, and drives the interrupt line. The register map
itself, with every offset, field and reset value, is in the "Register map"
section of ``doc/interface.rst``. Software sees it through ``sw/xt_regs.h``.

The files are ``rtl/csr/xt_csr.v`` (registers, job handshake, results and
interrupts), ``rtl/csr/xt_csr_trk.v`` (tracking settings, status and
commands), ``rtl/csr/xt_csr_axil.v`` (AXI4-Lite slave) and
``rtl/csr/xt_csr_rec_fifo.v`` (whole-record FIFO), listed in
``rtl/csr/csr.f``. Both register modules include the same saturating count
function from ``rtl/include/xt_sat_count.vh``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous active-low reset
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``,
       ``s_axil_r*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data, as in
       ``doc/interface.rst``
   * - ``m_axis_meas_tvalid``, ``tready``, ``tdata[63:0]``, ``tlast``
     - 
     - 
     - Record stream, four beats per record
   * - ``irq``
     - out
     - 1
     - High while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero
   * - ``code_cfg_all``
     - out
     - 640
     - Code configuration of link ``L`` at ``[80L+79:80L]``, fields
       ``XT_CODE_*``
   * - ``requant_shift``
     - out
     - 3
     - ``REQUANT[2:0]``
   * - ``job_submit``
     - out
     - 1
     - One-cycle pulse, a job is submitted
   * - ``job``
     - out
     - 352
     - Shadow registers in ``XT_JOB_*`` layout, valid with ``job_submit``
   * - ``job_abort``
     - out
     - 1
     - One-cycle pulse, abort the job of ``job_abort_link``
   * - ``job_abort_link``
     - out
     - 3
     - Link to abort, valid with ``job_abort``
   * - ``bank_err_clear``
     - out
     - 1
     - One-cycle pulse after a write that clears ``BANK_ERROR`` bits
   * - ``job_answer``
     - in
     - 1
     - Pulse, the sequencer has checked the submitted job
   * - ``job_accept``
     - in
     - 1
     - With ``job_answer``, the job is queued
   * - ``job_reason``
     - in
     - 5
     - With ``job_answer`` and ``!job_accept``, the rejection reason
   * - ``link_state``
     - in
     - 24
     - Job state of link ``L`` at ``[3L+2:3L]``, ``XT_JSTATE_*``
   * - ``engine_busy``
     - in
     - 1
     - The engine has frames in flight
   * - ``res_valid``
     - in
     - 1
     - Pulse, a job has finished
   * - ``res``
     - in
     - 224
     - Result fields ``XT_RES_*``, valid with ``res_valid``
   * - ``sample_time``
     - in
     - 48
     - Sample counter of the ingress
   * - ``sat_event``
     - in
     - 1
     - Pulse per saturated sample
   * - ``cap_drop``
     - in
     - 1
     - Pulse per dropped capture
   * - ``mem_err_pulse``
     - in
     - 6
     - One pulse per blocked memory access, bit = port code
   * - ``trk_state``
     - in
     - 24
     - Tracking state of link ``L`` at ``[3L+2:3L]``, ``XT_TSTATE_*``
   * - ``trk_status``
     - in
     - 216
     - Tracking status of link ``L`` at ``[27L+26:27L]``, fields
       ``XT_TST_*``
   * - ``trk_drop``, ``trk_overlap``, ``trk_lost``
     - in
     - 1 each
     - Pulses: a tracker sample dropped, a strobe not measured, a lock lost
   * - ``s_trk_rec_valid``, ``s_trk_rec_ready``, ``s_trk_rec_data``
     - in, out, in
     - 1, 1, 256
     - Measurement record offered whole to the record FIFO
   * - ``trk_cfg``
     - out
     - 800
     - Committed tracking settings of link ``L`` at ``[100L+99:100L]``,
       fields ``XT_TCFG_*``
   * - ``trk_stop_valid``, ``trk_stop_link``
     - out
     - 1, 3
     - Pulse, stop tracking the link
   * - ``trk_tracked``
     - out
     - 8
     - One bit per link in tracking state 1, 2 or 3

``awprot`` and ``arprot`` are not used, nor are address bits ``[1:0]``,
``mem_err_pulse[0]`` and ``res[223:202]``.

Register access
---------------

The slave keeps one request of each channel. It accepts a write address when
no write address is held and no write response waits, a write data beat
under the same condition, and a read address when no read address is held
and no read response waits. Every ready depends on registered state and
``rst_n`` only, never on a valid in the same cycle. The write address and data can arrive in
any order and in different cycles.

A write takes effect in the cycle after the later of its two handshakes, and
its response is valid in the following cycle. A read samples the registers
in the cycle after its address handshake, and its data is valid in the
following cycle. When a write takes effect in the cycle in which a read
would sample, the read samples one cycle later. Reads and writes are
therefore ordered by their handshakes:

- A read whose address handshake is in the same cycle as, or later than,
  the last handshake of a write returns the value after the write.
- A read whose address handshake is earlier returns the value before it.

Each channel answers its own requests in order. A write response and a read
response are independent of each other and can leave in any order. A read
of an unmapped address returns zero data with SLVERR.

With ``bready`` held high, ``bvalid`` is high two cycles after the cycle of
the later handshake, and the next write is accepted in the cycle after
``bvalid``. Back-to-back writes therefore complete one every three cycles,
and reads behave the same (60 of each took 181 cycles in the unit test).

A read of ``TIME_LO`` returns the sample counter in the cycle in which the
read samples, and latches bits ``[47:32]`` of that same value into
``TIME_HI``. Read ``TIME_LO`` first, then ``TIME_HI``.

Job submission
--------------

A full-strobe write of ``JOB_CMD`` with bit 0 set clears ``JOB_RESULT`` and,
in the next cycle, pulses ``job_submit``. ``job`` carries the shadow
registers and is stable from ``job_submit`` until the answer, because no
register access takes effect in that time. The sequencer must answer with
``job_answer`` in the cycle of ``job_submit`` or in one of the four cycles
after it.

From the cycle of ``job_submit`` until the cycle of ``job_answer`` (both
included) every ready of the register port is low, and held requests wait.
``JOB_RESULT`` takes the answer at the end of the ``job_answer`` cycle, so
the first register access after the submission already sees it. A rejection
sets interrupt 3. A ``job_answer`` outside this wait is ignored. Bits 3..0
of the reason go to ``JOB_RESULT[7:4]`` and bit 4 to ``JOB_RESULT[9]``, so
software written for release 1.0 reads every older reason unchanged.

``JOB_EXCISE`` (0x23C) is the fourteenth shadow register. Its bit 0 drives
the job's excision field and bits ``[15:8]`` its threshold, and the other
bits read 0.

Bit 1 of the same write pulses ``job_abort`` with ``job_abort_link`` =
``wdata[6:4]``, in the cycle after the write takes effect. When bits 0 and 1
are both set, ``job_abort`` and ``job_submit`` pulse in the same cycle. If
``wdata[6:4]`` is then the link of the new job and that link has a queued
job, the queued job is aborted and the new one is rejected with reason 9.
To replace a queued job, submit the new one after the abort result.

Results and records
-------------------

For every ``res_valid`` pulse the result registers of link ``res.link`` take
``res`` at the end of the cycle, and an acquisition record is offered to the
record FIFO in the same cycle. ``RES_STATE[2:0]`` shows the live
``link_state`` of the link while it is queued (1) or active (2). Otherwise
it shows the state of the link's last result, 0 after reset.
``RES_STATE[10:8]``, ``[23:16]`` and the other result registers always show
the last result. The metric is sent in the record only.
``RES_EXCISE`` of link ``L`` (0x500 + 0x4*L) takes the excision fields of
the result (on, shift and largest zeroed count), which also go to beat 2 of
the acquisition record (bits 63, 44:40 and 62:48). Both read 0 for a job
without excision.

The record FIFO holds eight whole records of four beats (2,048 bits of
flops). A record counts as held from the end of the cycle in which it is
written until the end of the cycle in which its last beat is accepted. A
record offered while eight records are held is dropped, which increments
``RECORD_DROPS`` and sets interrupt 5 at the end of that cycle. So a record
is never sent in part, and a record offered in the cycle in which the last
beat of a full FIFO leaves is still dropped. The first beat of a written
record can leave in the next cycle. Within a record ``tvalid`` stays high
from the first beat to the last, and ``tlast`` is set on the fourth beat.
``tdata`` and ``tlast`` are zero while ``tvalid`` is low.

Interrupt sources
-----------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Set at the end of a cycle with
   * - 0
     - ``res_valid`` and state detected (3)
   * - 1
     - ``res_valid`` and state not found (4)
   * - 2
     - ``res_valid`` and state aborted (5)
   * - 3
     - ``job_answer`` with ``!job_accept`` during a submission
   * - 4
     - ``trk_lost``
   * - 5
     - a dropped record
   * - 6
     - any of ``mem_err_pulse[5:1]``
   * - 7
     - ``cap_drop``
   * - 8
     - ``trk_drop``

A result with state error (6) sets none of bits 0 to 2. ``irq`` is a
combinational AND-OR of the ``IRQ_STATUS`` and ``IRQ_ENABLE`` flops, so it
rises in the cycle after the source pulse when the bit is enabled.

Counters
--------

``SAT_COUNT`` counts ``sat_event``, ``CAPTURE_DROPS`` counts ``cap_drop``,
``RECORD_DROPS`` counts dropped records, ``TRK_DROPS`` counts ``trk_drop``
and ``TRK_OVERLAPS`` counts ``trk_overlap``. Each stops at ``2^32-1``. A
full-strobe write of any value clears the counter. When an event arrives in
the cycle in which the write takes effect, the counter becomes 1.

Tracking registers
------------------

Each link has six staged settings registers and a committed copy of them.
A write changes only the staged value, and ``TRK_CMD[0]`` copies the staged
values of link ``TRK_CMD[6:4]`` into the committed copy at the end of the
cycle in which the write takes effect. Reset loads both copies with the
reset values of ``doc/interface.rst``. A read returns the staged value.

``trk_cfg`` is formed from the committed copy without a register stage. It
is the only place where the settings are limited, so every tracker unit
sees the same values:

.. list-table::
   :header-rows: 1

   * - Field
     - Value on ``trk_cfg``
   * - ``XT_TCFG_LOG2T``
     - ``TRK_PERIODS[3:0]``, 10 when below 10
   * - ``XT_TCFG_LOG2TP``
     - ``TRK_PERIODS[11:8]``, 8 when below 8
   * - ``XT_TCFG_MIN_SHIFT``
     - ``TRK_PERIODS[19:16]``
   * - ``XT_TCFG_KD``, ``KP``, ``KI``, ``KF``
     - ``TRK_GAINS[3:0]``, ``[11:8]``, ``[19:16]``, ``[27:24]``
   * - ``XT_TCFG_AID``
     - ``TRK_AID``
   * - ``XT_TCFG_PLL_THR``, ``XT_TCFG_CN0_THR``
     - ``TRK_PLL_THR[15:0]``, ``TRK_CN0_THR[15:0]``
   * - ``XT_TCFG_CN0_PULL``
     - ``TRK_CN0_THR[31:16]``
   * - ``XT_TCFG_LOCK_COUNT``
     - ``TRK_LOCK_COUNT[7:0]``, 1 when zero

``TRK_STATUS`` and ``TRK_TRACKED`` are read straight from ``trk_state`` and
``trk_status``. ``TRK_CMD[1]`` pulses ``trk_stop_valid`` with
``trk_stop_link`` = ``wdata[6:4]`` in the cycle after the write takes
effect, as ``JOB_CMD[1]`` does for an abort.

Reset
-----

While ``rst_n`` is low, ``awready``, ``wready``, ``arready``, ``bvalid``,
``rvalid``, ``m_axis_meas_tvalid``, ``irq``, ``job_submit``, ``job_abort``
and ``bank_err_clear`` are low, gated by ``rst_n`` from the first cycle of
reset. Reset drops every held request and every pending response, empties
the record FIFO, ends a submission wait without an answer and returns every
register to its reset value. In the first cycle after ``rst_n`` rises, all
three request channels are ready.

Verification
------------

The tests are in ``dv/unit/csr`` and the bound checker is
``dv/sva/xt_csr_sva.sv``. The checker asserts, on both AXI4-Lite channels
and on the record stream, that a valid is held until its ready and that the
payload is stable meanwhile, that a record has exactly four beats with no
gap, and that every ready and valid output is low in reset. ``csr_trk``
drives the tracker side. It commits every value of the three period
fields, checks ``trk_cfg`` and ``TRK_STATUS`` against their tables, and
counts tracker events and saturated samples into saturation from counters
preloaded near the top.

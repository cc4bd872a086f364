xt_mem
======

xt_mem is the shared sample and spectrum memory. It holds 28 banks of 4,096
words of 32 bits, each a single-port ``xt_ram_sp`` that maps to two
2,048 x 39 macros, and connects 16 client channels to them through a
registered crossbar. Every bank has an owner port, and an access from any
other port is blocked. Every channel can issue one access per cycle, and
read data returns exactly three cycles after the request.

The files are ``rtl/mem/xt_mem.v`` (top, banks and read return) and
``rtl/mem/xt_mem_xbar.v`` (decode, ownership and arbitration), listed in
``rtl/mem/mem.f``.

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
   * - ``ch_req``
     - in
     - 16
     - Request of channel ``c`` at bit ``c``
   * - ``ch_we``
     - in
     - 16
     - Write enable, valid with the request
   * - ``ch_addr``
     - in
     - 16 x 17
     - Channel ``c`` at ``[17c+16:17c]``: ``[16]`` lane, ``[15:0]`` lane
       word address
   * - ``ch_wdata``
     - in
     - 16 x 32
     - Channel ``c`` at ``[32c+31:32c]``
   * - ``ch_rdata``
     - out
     - 16 x 32
     - Channel ``c`` at ``[32c+31:32c]``
   * - ``bank_owner``
     - in
     - 28 x 3
     - Owner port code of bank ``b`` at ``[3b+2:3b]``
   * - ``err_pulse``
     - out
     - 6
     - Bit ``p`` pulses when an access of port ``p`` is blocked

Channels and ports
------------------

.. list-table::
   :header-rows: 1

   * - Channels
     - Port code
     - Port
   * - 0
     - 1
     - ingress write
   * - 1, 2
     - 2
     - wipe read
   * - 3, 4
     - 3
     - engine-output write
   * - 5 to 14
     - 4
     - product read
   * - 15
     - 5
     - tracker read

The map is fixed in the hardware. A channel may read or write whatever its
port name says; xt_mem does not check the direction.

Addressing
----------

Lane ``l = addr[16]`` and lane word address ``a = addr[15:0]`` select bank
``14*l + a[15:12]`` and row ``a[11:0]``. A lane word address of ``0xE000``
or above has no bank. An access to it is blocked like an ownership
violation.

Timing
------

A request in cycle ``t`` moves through three registered stages.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - ``t``
     - Request on the ports. At the end of the cycle the bank of every
       channel is decoded and registered, and ``bank_owner`` is registered
   * - ``t+1``
     - Each bank serves the lowest channel of its owner port that addresses
       it. The served channel's row, write enable and data are registered
   * - ``t+2``
     - The bank is accessed. A write changes the bank at the end of this
       cycle. ``err_pulse`` is high for a blocked access
   * - ``t+3``
     - ``ch_rdata`` carries the read data
   
The owner that is checked is the value on ``bank_owner`` in cycle ``t``,
the cycle of the request. A change of ``bank_owner`` in cycle ``t+1`` or
later does not affect that request. Because a write lands at the end of
cycle ``t+2``, a read of the same word requested in cycle ``t+1`` or later
returns the new data, and a read requested in cycle ``t`` by another channel
cannot reach the bank in the same cycle (the bank serves one channel).

``ch_rdata`` of a channel is driven from the bank's macro output through a
one-hot return select, without a register, so the client should register it.
It is zero in every cycle except ``t+3`` of a served read. A blocked read,
a write and no request all give zero three cycles later.

Ownership and conflicts
-----------------------

For each bank in cycle ``t+1`` the channels that request it in cycle ``t``
are split into those whose port equals the bank's owner and all others. The
others are blocked. Among the first group the lowest channel number is
served and the rest are blocked. A bank with owner 0 serves nobody.

A blocked write does not change any bank. A blocked read returns zero.
``err_pulse[p]`` is high in cycle ``t+2`` if at least one access of port
``p`` requested in cycle ``t`` was blocked, so several blocked accesses of
one port in one cycle give one pulse. ``err_pulse[0]`` is always zero.

Reset
-----

While ``rst_n`` is low no request is taken and the pipeline registers are
cleared, but the bank contents are kept. A request in cycle ``t`` is
dropped, without an error and without changing any bank, when ``rst_n`` is
low in cycle ``t`` or ``t+1``. A read whose ``rst_n`` is high in ``t`` and
``t+1`` but low in ``t+2`` reaches the bank and returns zero. A write whose
``rst_n`` is high in ``t`` and ``t+1`` lands whatever ``rst_n`` does in
``t+2``. ``err_pulse`` and ``ch_rdata`` are zero in the cycle after any
cycle with ``rst_n`` low. A request in the first cycle with ``rst_n`` high
is served normally.

Region Cache Microarchitecture
==============================

The region cache core runs on the home clock. Requests from the accelerator
cross into it through ``cha_rc_cdc``, go through the one-operation-a-cycle
pipeline ``cha_rc_pipe`` against the arrays of ``cha_rc_arrays``, and leave as
responses through the response buffer of the crossing. Misses wait in
``cha_rc_miss``, victims in ``cha_rc_wb``, and ``cha_rc_home`` holds one port
toward each home instance. ``cha_rc_regs`` holds the registers, counters and
error log.

Crossing
--------

``cha_rc_cdc`` moves accelerator requests from ``fab_clk`` to ``clk`` and
responses back. Each direction is an asynchronous FIFO (``cha_rc_async_fifo``)
of ``RC_CDC_DEPTH`` entries (16, or 4 at the formal size) with binary and Gray
pointers. Only the Gray pointers cross, each through ``cha_sync``, and the
entries are flops written on the writer's clock and read through a multiplexer
on the reader's clock. Every other signal that crosses is a single level that
goes through ``cha_sync``. ``cha_sync`` is the only multi-flop synchronizer of
the block, and ``cha_reset_sync`` is built from it.

Responses from the pipeline never wait. ``cha_rc_rsp_buffer`` writes each one
into a RAM of ``RC_TAGS`` entries (``cha_ram_1r1w``) at the address of its tag
and pushes the tag into a queue of the same depth. The oldest tag is read out
when the response FIFO has room for it and for the read before it, so the
buffer sends one response a cycle into the FIFO. A response can therefore
never overflow the buffer as long as every tag has at most one request in the
cache.

.. list-table:: Crossing ports
   :header-rows: 1
   :widths: 26 8 14 52

   * - Signal
     - Dir
     - Clock
     - Description
   * - ``acc_req_valid_i``, ``acc_req_ready_o``, ``acc_req_i``
     - in, out
     - ``fab_clk``
     - accelerator requests
   * - ``acc_rsp_valid_o``, ``acc_rsp_ready_i``, ``acc_rsp_o``
     - out, in
     - ``fab_clk``
     - accelerator responses
   * - ``cdc_pipe_req_valid_o``, ``pipe_cdc_req_ready_i``, ``cdc_pipe_req_o``
     - out, in
     - ``clk``
     - head of the request FIFO, taken by the pipeline
   * - ``pipe_cdc_rsp_valid_i``, ``pipe_cdc_rsp_i``
     - in
     - ``clk``
     - one response a cycle, always taken
   * - ``regs_cdc_fab_enable_i``
     - in
     - ``clk``
     - ``FAB_CTRL`` ENABLE
   * - ``cdc_regs_port_ready_o``, ``cdc_regs_reset_hold_o``, ``cdc_regs_fab_in_reset_o``, ``cdc_regs_reqs_o``
     - out
     - ``clk``
     - ``FAB_STATUS`` fields

Normal operation
~~~~~~~~~~~~~~~~

The port accepts a request while it is open, enabled and the request FIFO is
not full. ``FAB_CTRL`` ENABLE reaches the fabric side through ``cha_sync``, so
the port closes within 3 fabric cycles of the write. The core
counts the requests it holds (``REQS``): one more for each request the
pipeline takes from the FIFO and one less for each response the pipeline
writes, dropped or not. ``PORT_READY`` is the fabric side's ready state seen on
``clk``, through a register and ``cha_sync``, held one cycle longer and held
while a request it accepted waits in the FIFO. To stop the port, you clear ENABLE and wait until ``PORT_READY`` and
``REQS`` both read 0. No request of the accelerator is then in the cache.

The figures below were measured by ``make unit UNIT=cha_rc_cdc_tb`` with the
fabric clock at the home clock and a different phase.

.. list-table:: Crossing figures at equal clocks
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Measured
   * - requests accepted and responses delivered in 2,000 fabric cycles, pipeline always ready
     - 2,000 and 2,000
   * - request accepted at the port to taken by the pipeline, alone
     - 3 home cycles
   * - response from the pipeline to valid at the port, alone
     - 5 fabric cycles
   * - end of a fabric reset to the first accepted request, nothing in the core
     - 7 or 8 fabric cycles

Resets
~~~~~~

No port accepts a transfer while the logic behind it is in reset. The core
reset ``rst_n`` resets both sides of the crossing, and the fabric reset
``fab_rst_n`` resets the port alone. Each domain sees each reset through its
own ``cha_reset_sync``, which asserts at once and releases on the domain's
clock.

.. list-table:: Reset domains of the crossing
   :header-rows: 1
   :widths: 24 28 48

   * - Reset
     - Synchronized to
     - Flops
   * - ``rst_n``
     - ``clk`` (by the integrator)
     - request FIFO read side, response FIFO write side, response buffer, request count, hold
   * - ``rst_n``
     - ``fab_clk``
     - request FIFO write side, response FIFO read side
   * - ``rst_n`` and ``fab_rst_n``
     - ``fab_clk``
     - port: the alive flag, the open and enable synchronizers, port ready
   * - ``rst_n`` and ``fab_rst_n``
     - ``clk``, three stages
     - the open flag, and through ``cha_sync`` the core's view of a fabric reset

The fabric can be reset at any time, with its clock running or stopped, while
the core runs. Its requests still in the request FIFO are discarded, its
requests in the core complete and their responses are dropped, and the port
stays closed until none of its requests is left in the core. A new
accelerator therefore never has a tag in common with an old request, and no
response of the old accelerator reaches it. The handshake runs as follows.

#. ``fab_rst_n`` falls. The port's reset asserts at once, so ``acc_req_ready_o``
   and ``acc_rsp_valid_o`` fall in the same instant, and the open flag of the
   core clears.
#. Within 3 home cycles the core sees the fabric in reset (``FAB_IN_RESET``), and
   it enters the hold (``RESET_HOLD``) a cycle later. While held, the core pops and discards the
   request FIFO one entry a cycle, empties the response buffer and drops every
   response of the pipeline. A request already offered to the pipeline stays
   offered until it is taken, which keeps the valid and ready rules, and its
   response is dropped like the others. The fabric side pops and discards the
   response FIFO one entry a cycle for as long as its port is not open.
#. The hold ends in the first cycle in which the core no longer sees the fabric
   in reset, the fabric side reports itself out of reset (its alive flag through
   ``cha_sync``), ``REQS`` is 0, and the response buffer and both FIFOs are
   empty. The open flag sets in that cycle.
#. The open flag reaches the fabric through ``cha_sync`` within 3 fabric cycles
   and opens the port, so a request presented from the first cycle after the
   reset is accepted then.

The fabric reset does not reset the FIFO pointers. A pointer that jumped to 0
would change several Gray bits at once, which the other side cannot tell from
a pointer in motion. Each side instead discards up to the other side's
pointer, one entry a cycle, so every pointer moves by one Gray step at a time.

The open flag's reset synchronizer has three stages against two for the core's
view of the fabric reset. The open flag is then still in reset when that view
is certain to show the reset, so the core never opens the port on a view of
the fabric taken before the reset.

A fabric reset that asserts on a fabric clock edge that writes a request, or
pops a response, can leave that entry and the one changing bit of its Gray
pointer unresolved for a cycle. Either value of the bit is a valid pointer, and
the entry is one that the hold discards.

With the fabric clock stopped the core keeps running. It completes the
requests it holds and keeps their responses in the buffer, which has an entry
for every tag. A fabric reset with the clock stopped closes the port at once,
and the hold lasts until the fabric clock runs again, because the fabric side
must report itself out of reset. ``FAB_IN_RESET`` shows ``fab_rst_n`` as the
core sees it and falls once the reset is released, even with the clock stopped.

A core reset loses every request in the crossing and in the core, so you must
reset the accelerator with the core, or have it forget the requests it has
outstanding. The port is closed during the core reset and opens by the same
handshake afterwards.

Checks
~~~~~~

``cha_rc_cdc_checker`` is bound to ``cha_rc_cdc``. It asserts that every Gray
pointer moves by at most one bit on each edge of its clock, that neither FIFO
overflows or underflows, that the buffer writes the response FIFO only when
there is room, and that the tag queue never fills. At the port it asserts that
nothing is accepted or delivered while either reset is active, and that a
response waiting for ready is held stable. Toward the pipeline it asserts the
valid and ready rules, that no new request is offered while held, that the
port opens only with nothing of the old fabric left, and that every response
has exactly one request of its tag in the core.

The unit testbench ``cha_rc_cdc_tb`` runs random traffic against a model of the
pipeline and the accelerator with backpressure on both sides, and checks
every request at the pipeline against the one sent and every response against
its request. It passed the cases below at the product size with seeds 1 to 6,
and with seed 1 in Verilator as well as in the simulator.
At the formal size its rate check and the set-up checks of the reset cases
fail, because four tags cannot carry one request a cycle or fill the response
buffer, and no assertion fails.

.. list-table:: Crossing testbench
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Result
   * - random traffic with the fabric clock at 0.25, 0.5, 0.9, 1.0 and 1.2 times the home clock
     - every request answered once
   * - fabric clock stopped with requests in the core, then restarted
     - every request answered once
   * - fabric reset with requests in the core and responses in the buffer, at 0.5, 1.2 (a pulse shorter than a home cycle) and 0.25, and with the clock stopped
     - no old response delivered, no request accepted while an old one is in the core
   * - core reset alone in traffic
     - nothing accepted in reset, traffic resumes
   * - a request held valid through each reset
     - accepted once the port opens
   * - port disabled in traffic
     - nothing accepted, status reads idle

Pipeline
--------

Arrays
------

Miss table
----------

Writeback table
---------------

Home ports
----------

Registers and error log
-----------------------

``cha_rc_regs`` holds the APB4 registers, the counters, the timeout tick and
the interrupt, and ``cha_rc_error_log`` holds the error log. The register map
is in the specification, and ``sw/cha_rc_regs.h`` gives it to software. The
script ``dv/unit/rc_regs/check_rc_register_map.py`` compares the register
table of the specification, the header, the offsets of ``cha_rc_pkg`` and the
decode of ``cha_rc_regs`` and fails on any difference or on a line it cannot
parse.

The port follows the home's APB4 rules. ``PREADY`` is always high, and the read
data and ``PSLVERR`` are captured in the setup phase. ``PSLVERR`` is raised for
an unmapped offset, including any offset with bits [1:0] set, and for a write
to a read-only register, and such a write changes nothing. A read of a
write-only register returns 0. Writes act in the access phase and change only
the bytes whose ``PSTRB`` bit is set.

.. list-table:: Register block ports
   :header-rows: 1
   :widths: 30 8 62

   * - Signal
     - Dir
     - Description
   * - ``regs_cdc_fab_enable_o``
     - out
     - ``FAB_CTRL`` ENABLE
   * - ``cdc_regs_*_i``
     - in
     - ``FAB_STATUS`` fields from the crossing
   * - ``regs_all_timeout_tick_o``
     - out
     - one-cycle pulse every ``MISS_TIMEOUT`` cycles, none while it is 0
   * - ``regs_home_abort_o``
     - out
     - pulse per home in the access cycle of a ``HOME_CMD`` write with ``PSTRB[0]`` set
   * - ``home_abort_i``, ``pipe_regs_abort_busy_i``
     - in
     - abort of a home, and the pipeline's level while it ends the home's entries
   * - ``home_regs_epoch_i``
     - in
     - epoch of each home
   * - ``pipe_regs_lines_valid_i``
     - in
     - valid lines of each home's quarter
   * - ``pipe_regs_events_i``, ``wb_regs_events_i``
     - in
     - counter events of the pipeline with its miss table, and of the writeback table
   * - ``err_valid_i``, ``err_rec_i``
     - in
     - error records, one lane a source
   * - ``home_regs_err_lost_i``
     - in
     - a record that a home port could not queue, per home

``ABORT_BUSY`` of a home is a register of the abort pulse or the pipeline's
busy level, because that level starts a cycle after the abort. It reads 1 from
the cycle after the abort until the cycle after the level falls, and the fall
sets the home's abort done bit in ``IRQ_STATUS``.

The tick counter restarts after every tick. When you write a smaller
``MISS_TIMEOUT``, the next tick comes at most that many cycles later. An entry
of the miss or writeback table reports after two ticks, so between one and
two timeouts after it started.

The counters add the events of the three units in a register stage and count
them a cycle later, saturating at 0xFFFFFFFF. A ``COUNTER_CLEAR`` write drops
every event before its access cycle and keeps those of that cycle. The
timeout bit of ``IRQ_STATUS`` is set from the unregistered sum, so the
interrupt follows a timeout within 2 cycles.

A status bit is set by its event and cleared by writing 1 to it, and an event
in the same cycle as the clearing write leaves the bit set. ``irq_o`` is
registered from the enabled status bits, so it follows them one cycle later.

The error log keeps ``RC_LOG_DEPTH`` (8) records in a ring of flops. Each lane
carries one record a cycle, and the records of one cycle enter the log in the
next cycle in lane order: the home ports first, then the miss table of each
home, the writeback table of each home and the pipeline. When the log has room
for fewer records than arrive, the first ones in that order are stored, and
the rest add to the lost count in ``ERRLOG_STATUS``, which saturates at
0xFFFF. A record that a home port could not queue on its way to the log adds to
the lost count in the same way. A record that enters sets ``IRQ_STATUS`` bit 0, and a lost one sets bit
1. ``ERRLOG_ADDR_LO`` and ``ERRLOG_ADDR_HI`` give the byte address of the
record's line, with bits [5:0] zero. Any write to ``ERRLOG_POP`` removes the
oldest record, and a write to an empty log does nothing.

``cha_rc_regs_checker`` is bound to ``cha_rc_regs``. It asserts ``PREADY``,
``PSLVERR`` only in the access phase, abort pulses only from a ``HOME_CMD``
write, the abort busy bits, the interrupt rising and falling a cycle after the
enabled status, the tick period, counters that only grow between clears, and
the error log against a reference log. The unit testbench ``cha_rc_regs_tb``
(``make unit UNIT=cha_rc_regs_tb``) checks reset values, byte strobes, every
``PSLVERR`` case, write-only reads, the tick, aborts, interrupts, counters,
lines valid and the error log with lost records, at both sizes. It passed 323
checks at the product size and 314 at the formal size with seed 1.

Cartmel-HA Interface Specification
==================================

``cha_top`` is the coherence home agent for one quarter of host memory. Four
instances are interleaved by 64-byte line, and address bits [7:6] select the
instance. The home serializes every access to a line in its own quarter, keeps an
inclusive snoop filter of the lines held by the host cache and by four
accelerator regions, snoops or recalls copies before it grants a line, and reads
and writes memory through one AXI5 manager port. The host is one requester with
MESI states. A region holds a line Invalid or Owned, never Shared, so every snoop
a region receives is a recall.

This page specifies everything seen at the ports and registers of ``cha_top``.
Types, opcodes and sizes are those of the package ``cha_pkg``, whose identifiers
are used throughout. Figures are for the product sizes. The formal sizes
(``CHA_FORMAL_SIZE``) change the figures but none of the rules.

.. list-table::
   :header-rows: 1
   :widths: 44 24 16 16

   * - Parameter
     - Name
     - Product
     - Formal
   * - Regions
     - ``NUM_REGIONS``
     - 4
     - 2
   * - Tracker entries
     - ``NUM_TRACKERS``
     - 64
     - 4
   * - Victim slots, and tracker entries reserved for victims
     - ``NUM_VICTIMS``, ``VICTIM_RESERVE``
     - 24, 16
     - 1, 1
   * - Tracker entries for requests and walk transactions
     - ``REQUEST_LIMIT``
     - 48
     - 3
   * - Filter sets, and the address bits of set and tag
     - ``SF_SETS``
     - 512, [16:8], [47:17]
     - 4, [9:8], [47:10]
   * - Filter ways
     - ``SF_WAYS``
     - 16
     - 2
   * - Credits a region gets at enable
     - ``REGION_CREDITS``
     - 8
     - 2
   * - Memory reads in flight
     - ``MEM_READS``
     - 48
     - 4
   * - Writeback buffer lines
     - ``WB_LINES``
     - 16
     - 2
   * - Allocation FIFO entries
     - ``ALLOC_FIFO_DEPTH``
     - 64
     - 4
   * - ``WALK_LIMIT`` reset and field width
     - ``WALK_MAX``
     - 16, 5 bits
     - 1, 1 bit

At the formal sizes ``CONFIG`` resets to 0x00001042 and ``CREDITS`` to 2.

Clock and reset
---------------

The home has one clock, ``clk``, at 333 MHz, and one active-low asynchronous
reset, ``rst_n``, which the integrator deasserts synchronously to ``clk``. APB4
runs on the same clock. The home is therefore one clock domain, and its reset is
the only reset. No part of the home can be reset alone, and a reset of its clock
domain is a reset of the whole block as described here.

The reset clears every transaction, every tracked line, the error log, the
counters and the registers. The home keeps nothing that a requester or the memory
controller could still be owed, so the host agent, the region wrappers and the
memory controller must be reset together with the home. A neighbour that kept
state across the reset of the home would hold lines the filter no longer tracks,
or answer on AXI IDs that the home reuses.

While ``rst_n`` is low, and then for ``SF_SETS`` (512) cycles while the filter
memory is cleared one set per cycle, no port accepts a transfer:

* ``host_req_ready_o`` and every other ``*_ready_o`` are low.
* ``region_credit_o`` is low.
* Every ``*_valid_o`` is low.

Counting the first rising edge of ``clk`` with ``rst_n`` high as cycle 1, no
transfer is accepted and no output is valid in cycles 1 to 512, and the ports are
open by cycle 520. A requester may present a transfer at any time, including
during reset, and it waits for ``ready`` as usual.

The APB4 port works from cycle 1. Every region leaves reset isolated with epoch
0 and a credit count of 0, so it has no credits until software enables it. An enable written during the
filter clear takes effect at once, but its credit pulses wait for the end of the
clear.

Ports
-----

Port numbers are used in the error log. Regions are ports 0 to 3 and the host is
port 4 (``HOST_PORT``).

Clock, reset and strap
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 15 50

   * - Signal
     - Dir
     - Type
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, deasserted synchronously
   * - ``instance_id_i``
     - in
     - ``INSTANCE_W`` (2)
     - strap, must be stable from reset; a request is for this instance only if address bits [7:6] equal it

Host port
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 50

   * - Signal
     - Dir
     - Type
     - Description
   * - ``host_req_valid_i``
     - in
     - 1
     - request valid
   * - ``host_req_ready_o``
     - out
     - 1
     - request ready
   * - ``host_req_i``
     - in
     - ``cha_req_t``
     - request
   * - ``host_snp_valid_o``
     - out
     - 1
     - snoop valid
   * - ``host_snp_ready_i``
     - in
     - 1
     - snoop ready
   * - ``host_snp_o``
     - out
     - ``cha_snp_t``
     - snoop (``SNP_INVALIDATE``)
   * - ``host_rsp_in_valid_i``
     - in
     - 1
     - host-to-home response valid
   * - ``host_rsp_in_ready_o``
     - out
     - 1
     - host-to-home response ready
   * - ``host_rsp_in_i``
     - in
     - ``cha_rsp_t``
     - acknowledge or snoop answer
   * - ``host_rsp_out_valid_o``
     - out
     - 1
     - home-to-host response valid
   * - ``host_rsp_out_ready_i``
     - in
     - 1
     - home-to-host response ready
   * - ``host_rsp_out_o``
     - out
     - ``cha_rsp_t``
     - completion or data request
   * - ``host_dat_in_valid_i``
     - in
     - 1
     - host-to-home data valid
   * - ``host_dat_in_ready_o``
     - out
     - 1
     - host-to-home data ready
   * - ``host_dat_in_i``
     - in
     - ``cha_dat_t``
     - writeback or snoop data beat
   * - ``host_dat_out_valid_o``
     - out
     - 1
     - home-to-host data valid
   * - ``host_dat_out_ready_i``
     - in
     - 1
     - home-to-host data ready
   * - ``host_dat_out_o``
     - out
     - ``cha_dat_t``
     - read data beat

Region ports
~~~~~~~~~~~~

Every region signal is an array indexed by region number, ``[NUM_REGIONS-1:0]``.
The region request channel has no ready. A region sends a request by holding
``region_req_valid_i[r]`` high for one cycle, and only while it holds a credit.

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 50

   * - Signal
     - Dir
     - Type (per region)
     - Description
   * - ``region_req_valid_i``
     - in
     - 1
     - request valid, one request per cycle in which it is high
   * - ``region_req_i``
     - in
     - ``cha_req_t``
     - request
   * - ``region_credit_o``
     - out
     - 1
     - one-cycle pulse, one request credit returned
   * - ``region_epoch_o``
     - out
     - ``EPOCH_W`` (2)
     - the region's current epoch
   * - ``region_snp_valid_o``
     - out
     - 1
     - recall valid
   * - ``region_snp_ready_i``
     - in
     - 1
     - recall ready
   * - ``region_snp_o``
     - out
     - ``cha_snp_t``
     - recall (``SNP_RECALL``)
   * - ``region_rsp_in_valid_i``
     - in
     - 1
     - region-to-home response valid
   * - ``region_rsp_in_ready_o``
     - out
     - 1
     - region-to-home response ready
   * - ``region_rsp_in_i``
     - in
     - ``cha_rsp_t``
     - acknowledge or recall answer
   * - ``region_rsp_out_valid_o``
     - out
     - 1
     - home-to-region response valid
   * - ``region_rsp_out_ready_i``
     - in
     - 1
     - home-to-region response ready
   * - ``region_rsp_out_o``
     - out
     - ``cha_rsp_t``
     - completion or data request
   * - ``region_dat_in_valid_i``
     - in
     - 1
     - region-to-home data valid
   * - ``region_dat_in_ready_o``
     - out
     - 1
     - region-to-home data ready
   * - ``region_dat_in_i``
     - in
     - ``cha_dat_t``
     - write or recall data beat
   * - ``region_dat_out_valid_o``
     - out
     - 1
     - home-to-region data valid
   * - ``region_dat_out_ready_i``
     - in
     - 1
     - home-to-region data ready
   * - ``region_dat_out_o``
     - out
     - ``cha_dat_t``
     - read data beat

AXI5 memory manager
~~~~~~~~~~~~~~~~~~~

The channel payloads are the packed structs of ``cha_pkg``. The port carries only
the fields listed, and the memory controller takes every other AXI5 signal at its
default (no cache, protection, QoS, region or user attributes).

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 50

   * - Signal
     - Dir
     - Type
     - Description
   * - ``axi_ar_valid_o``
     - out
     - 1
     - read address valid
   * - ``axi_ar_ready_i``
     - in
     - 1
     - read address ready
   * - ``axi_ar_o``
     - out
     - ``cha_axi_ax_t``
     - ARID, ARADDR, ARLEN, ARSIZE, ARBURST
   * - ``axi_r_valid_i``
     - in
     - 1
     - read data valid
   * - ``axi_r_ready_o``
     - out
     - 1
     - read data ready
   * - ``axi_r_i``
     - in
     - ``cha_axi_r_t``
     - RID, RDATA, RRESP, RLAST, RPOISON
   * - ``axi_aw_valid_o``
     - out
     - 1
     - write address valid
   * - ``axi_aw_ready_i``
     - in
     - 1
     - write address ready
   * - ``axi_aw_o``
     - out
     - ``cha_axi_ax_t``
     - AWID, AWADDR, AWLEN, AWSIZE, AWBURST
   * - ``axi_w_valid_o``
     - out
     - 1
     - write data valid
   * - ``axi_w_ready_i``
     - in
     - 1
     - write data ready
   * - ``axi_w_o``
     - out
     - ``cha_axi_w_t``
     - WDATA, WSTRB, WLAST, WPOISON
   * - ``axi_b_valid_i``
     - in
     - 1
     - write response valid
   * - ``axi_b_ready_o``
     - out
     - 1
     - write response ready
   * - ``axi_b_i``
     - in
     - ``cha_axi_b_t``
     - BID, BRESP

APB4 registers and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 50

   * - Signal
     - Dir
     - Type
     - Description
   * - ``apb_psel_i``
     - in
     - 1
     - PSEL
   * - ``apb_penable_i``
     - in
     - 1
     - PENABLE
   * - ``apb_pwrite_i``
     - in
     - 1
     - PWRITE
   * - ``apb_paddr_i``
     - in
     - ``APB_ADDR_W`` (12)
     - byte address; an address with bits [1:0] not zero is unmapped
   * - ``apb_pwdata_i``
     - in
     - 32
     - PWDATA
   * - ``apb_pstrb_i``
     - in
     - 4
     - PSTRB, byte strobes of a write
   * - ``apb_pprot_i``
     - in
     - 3
     - PPROT, ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - PRDATA
   * - ``apb_pready_o``
     - out
     - 1
     - PREADY, always high (no wait states)
   * - ``apb_pslverr_o``
     - out
     - 1
     - PSLVERR, for an unmapped address, a write to a read-only register or a refused ``CMD`` write
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any bit of ``IRQ_STATUS`` is set together with its ``IRQ_ENABLE`` bit

Messages
--------

Every channel carries one packed struct per transfer. The first field is the most
significant. A line is 64 bytes and is moved as two 256-bit beats. Beat 0 holds
bytes 0 to 31 of the line, beat 1 bytes 32 to 63, and byte ``i`` of a beat is
``data[8*i+7:8*i]`` with byte enable ``byte_en[i]``. Poison bit ``j`` covers the
64-bit word ``data[64*j+63:64*j]``.

Addresses are 48-bit byte addresses. Bits [5:0] are the byte offset and are
ignored on requests, bits [7:6] select the instance, bits [16:8] are the filter
set and bits [47:17] the tag.

Request, ``cha_req_t`` (62 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 10 15 60

   * - Field
     - Bits
     - Type
     - Meaning
   * - ``opcode``
     - [61:58]
     - ``cha_opcode_e``
     - request opcode
   * - ``txn_id``
     - [57:50]
     - 8
     - requester's transaction ID, returned in every answer
   * - ``addr``
     - [49:2]
     - 48
     - byte address of the line; bits [5:0] ignored
   * - ``epoch``
     - [1:0]
     - ``cha_epoch_t``
     - region's current epoch; ignored on the host port

A requester may have any number of requests outstanding with one ``txn_id``. The
home does not check IDs for uniqueness and returns them unchanged.

Snoop, ``cha_snp_t`` (58 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 10 15 60

   * - Field
     - Bits
     - Type
     - Meaning
   * - ``opcode``
     - [57:56]
     - ``cha_snp_op_e``
     - ``SNP_INVALIDATE`` on the host port, ``SNP_RECALL`` on a region port
   * - ``trk_id``
     - [55:48]
     - 8
     - tracker number, to be returned in the answer and its data
   * - ``addr``
     - [47:0]
     - 48
     - byte address of the line, bits [5:0] zero

Response, ``cha_rsp_t`` (25 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 10 15 60

   * - Field
     - Bits
     - Type
     - Meaning
   * - ``opcode``
     - [24:21]
     - ``cha_rsp_op_e``
     - response opcode
   * - ``txn_id``
     - [20:13]
     - 8
     - home to requester: the request's ``txn_id``; requester to home: ignored, send 0
   * - ``trk_id``
     - [12:5]
     - 8
     - tracker number; home to requester: the tracker of the transaction; requester to home: the tracker being answered
   * - ``grant``
     - [4:3]
     - ``cha_grant_e``
     - state granted by a completion; ignored from requesters
   * - ``error``
     - [2]
     - 1
     - error answer; ignored from requesters
   * - ``epoch``
     - [1:0]
     - ``cha_epoch_t``
     - requester to home: the region's current epoch (ignored from the host); home to requester: no meaning

Data beat, ``cha_dat_t`` (314 bits)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 15 12 15 58

   * - Field
     - Bits
     - Type
     - Meaning
   * - ``txn_id``
     - [313:306]
     - 8
     - home to requester: the request's ``txn_id``; requester to home: ignored, send 0
   * - ``trk_id``
     - [305:298]
     - 8
     - tracker number, as for responses
   * - ``beat``
     - [297]
     - 1
     - 0 for bytes 0 to 31, 1 for bytes 32 to 63
   * - ``grant``
     - [296:295]
     - ``cha_grant_e``
     - state granted with read data; ignored from requesters
   * - ``error``
     - [294]
     - 1
     - error answer; ignored from requesters
   * - ``epoch``
     - [293:292]
     - ``cha_epoch_t``
     - as for responses
   * - ``byte_en``
     - [291:260]
     - 32
     - bytes carried; all ones on every home-to-requester beat
   * - ``poison``
     - [259:256]
     - 4
     - one bit per 64-bit word
   * - ``data``
     - [255:0]
     - 256
     - data

The data of a poisoned word has no defined value. A tracker number is 6 bits
(``TRK_W``) and travels zero-extended in the 8-bit ``trk_id`` fields.

Memory channels
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Struct
     - Fields, most significant first
     - Values driven by the home
   * - ``cha_axi_ax_t`` (67 bits)
     - ``id`` [66:61], ``addr`` [60:13], ``len`` [12:5], ``size`` [4:2], ``burst`` [1:0]
     - AR: ``id`` is the tracker number. AW: ``id`` is 0. ``addr`` is the line address with bits [5:0] zero, ``len`` 1, ``size`` 5 (32 bytes), ``burst`` INCR
   * - ``cha_axi_r_t`` (269 bits)
     - ``id`` [268:263], ``data`` [262:7], ``resp`` [6:5], ``last`` [4], ``poison`` [3:0]
     - driven by memory; two beats per read, ``last`` on the second
   * - ``cha_axi_w_t`` (293 bits)
     - ``data`` [292:37], ``strb`` [36:5], ``last`` [4], ``poison`` [3:0]
     - two beats per write in address order, ``last`` on the second; ``poison`` is WPOISON
   * - ``cha_axi_b_t`` (8 bits)
     - ``id`` [7:2], ``resp`` [1:0]
     - driven by memory

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Identifier
     - Value
     - Use
   * - ``OP_READ_SHARED``
     - 1
     - host read for a Shared copy
   * - ``OP_READ_UNIQUE``
     - 2
     - host read for a unique copy
   * - ``OP_CLEAN_UNIQUE``
     - 3
     - host upgrade of a Shared copy to unique
   * - ``OP_WRITEBACK``
     - 4
     - host or region write of a held dirty line
   * - ``OP_EVICT``
     - 5
     - host or region drop of a held clean line
   * - ``OP_READ_OWN``
     - 6
     - region read for ownership
   * - ``OP_WRITE_PARTIAL``
     - 7
     - region write of bytes of a line it does not own
   * - ``RSP_COMP``
     - 1
     - home: completion
   * - ``RSP_COMP_DATAREQ``
     - 2
     - home: completion that also asks for the write data
   * - ``RSP_ACK``
     - 3
     - requester: completion acknowledge
   * - ``RSP_SNP_ACK``
     - 4
     - requester: snoop or recall answer without data
   * - ``RSP_SNP_ACK_DATA``
     - 5
     - requester: snoop or recall answer followed by two data beats
   * - ``SNP_INVALIDATE``
     - 1
     - home: invalidate the host's copy
   * - ``SNP_RECALL``
     - 2
     - home: write back if dirty and invalidate a region's copy

The host may send opcodes 1 to 5 and a region opcodes 4 to 7. Every other value
(``OP_NONE``, 8 to 15, and the other side's opcodes) is an opcode error.

Grants
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Identifier
     - Value
     - State the requester may take
   * - ``GRANT_NONE``
     - 0
     - nothing; used by every write and evict completion and every error answer
   * - ``GRANT_SHARED``
     - 1
     - host Shared
   * - ``GRANT_UNIQUE``
     - 2
     - host Exclusive (clean); the host may then write it and hold it Modified
   * - ``GRANT_OWNED``
     - 3
     - region Owned, clean

Data delivered to a requester is always clean. Dirty data that the home collects
by a snoop or recall on the way is written to memory by the home.

Requests and answers
--------------------

The home answers every request exactly once with either a completion on the
response channel or two data beats on the data channel. A read and a clean-unique
are finished by the requester's ``RSP_ACK``, which carries the ``trk_id`` of the
answer. A writeback, an evict, a write-partial and every error answer need no
acknowledge.

An ``RSP_COMP`` with ``GRANT_NONE`` and an error answer ask the requester for
nothing, so their transaction ends once the home has queued the answer. The
tracker can then serve a later request whose answer leaves first, and the queued
answer can therefore carry a ``trk_id`` for which a requester already owes an
acknowledge. Every other answer carries a ``trk_id`` that no requester owes an
acknowledge for.

Only host reads, a clean-unique answered with data and a read-own allocate a
filter entry. A writeback, evict or write-partial of a line the filter does not
track changes nothing in the filter, so a writeback of an untracked line is
always stale.

Host requests
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Request
     - Home's answer
     - Filter afterwards
   * - ``OP_READ_SHARED``
     - Two data beats with ``GRANT_SHARED``. The host then sends ``RSP_ACK``.
     - host present
   * - ``OP_READ_UNIQUE``
     - Two data beats with ``GRANT_UNIQUE``, then ``RSP_ACK``.
     - host present
   * - ``OP_CLEAN_UNIQUE``
     - If the host is still present, ``RSP_COMP`` with ``GRANT_UNIQUE``. If the host is no longer present (it was snooped out meanwhile), two data beats with ``GRANT_UNIQUE``. ``RSP_ACK`` follows either way.
     - host present
   * - ``OP_WRITEBACK``
     - If the host is present, ``RSP_COMP_DATAREQ`` with ``GRANT_NONE``. The host then sends the line as two beats with the ``trk_id`` of the data request, and the line is written to memory. If the host is not present the writeback is stale: ``RSP_COMP`` with ``GRANT_NONE``, and the host sends no data.
     - host not present
   * - ``OP_EVICT``
     - ``RSP_COMP`` with ``GRANT_NONE``.
     - host not present

If a region owns the line, a host read, or a clean-unique answered with data,
recalls it first, while memory is read in parallel. The home does not snoop the
host for the host's own requests, because the host holds the line at most clean
when it reads it.

Region requests
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Request
     - Home's answer
     - Filter afterwards
   * - ``OP_READ_OWN``
     - Two data beats with ``GRANT_OWNED``. The region then sends ``RSP_ACK``.
     - owner is the region, host not present
   * - ``OP_WRITEBACK``
     - If the region is the owner, ``RSP_COMP_DATAREQ`` with ``GRANT_NONE``. The region then sends two beats with byte enables, and memory is written with WSTRB equal to the byte enables. Otherwise the writeback is stale: ``RSP_COMP`` with ``GRANT_NONE`` and no data.
     - owner cleared if it was the region
   * - ``OP_EVICT``
     - ``RSP_COMP`` with ``GRANT_NONE``.
     - owner cleared if it was the region
   * - ``OP_WRITE_PARTIAL``
     - The home first snoops the host or recalls the owner (whichever region it is, the writer included). Only when that answer is complete does it send ``RSP_COMP_DATAREQ`` with ``GRANT_NONE``. The region then sends two beats with byte enables. The line written to memory is the snoop or recall data with the region's enabled bytes on top, with WSTRB set for every byte that either supplied.
     - line untracked

Before granting a read-own the home snoops the host if it is present and recalls
the owner if a region owns the line, the requester included. Either way the home
reads memory in parallel.

Snoops and recalls
~~~~~~~~~~~~~~~~~~

The host is snooped with ``SNP_INVALIDATE``. It answers ``RSP_SNP_ACK`` if it held
the line clean or not at all, or ``RSP_SNP_ACK_DATA`` followed by two data beats
with ``byte_en`` all ones if it held the line Modified. It invalidates the line
in either case.

A region is recalled with ``SNP_RECALL``. It answers ``RSP_SNP_ACK`` if it held the
line clean or not at all, or ``RSP_SNP_ACK_DATA`` followed by two data beats if it
held it dirty. It invalidates the line in either case. Recall data must have
``byte_en`` all ones.

Every answer and its data carry the ``trk_id`` of the snoop. A requester whose
writeback for the line has been sent but not yet answered still holds the line,
and answers with its data.

Memory access
~~~~~~~~~~~~~

Whenever the requester needs data, the home reads memory at once, in parallel
with any snoop or recall. Memory data fills only the bytes that snoop, recall or
requester data have not written. A write-partial, a writeback and an evict read
no memory.

Writes to memory are posted. A transaction that writes memory ends when the line
has entered the writeback buffer, and the writeback buffer issues AW and W in the
order the lines entered it, all with AWID 0. A new write of a line may merge into
a buffered write of the same line that has not yet been issued on AW, so the
number of AW transfers for a line can be smaller than the number of writes. WSTRB
has a bit set for every byte the home holds valid, and WPOISON carries the
line's poison bits.

Flow control
------------

Valid and ready
~~~~~~~~~~~~~~~

Every channel except the region request channel is valid/ready in both
directions. A transfer takes place in a cycle in which valid and ready are both
high. Once valid is high it stays high, with its payload unchanged, until the
transfer. Valid must not depend on ready. The home follows the same rules on
every channel it drives, AXI included.

Every read has its data buffer slot before AR is issued, so memory answers
never wait on the requesters. After the filter clear, ``axi_r_ready_o`` is never
low for more than 8 consecutive cycles, and ``axi_b_ready_o`` never for more than
2. The inbound readies ``host_rsp_in_ready_o``, ``host_dat_in_ready_o``,
``region_rsp_in_ready_o`` and ``region_dat_in_ready_o`` never wait on a request,
a snoop or an outbound channel, so inbound answers and data always drain.

Region credits
~~~~~~~~~~~~~~

A region sends a request only while it holds a credit, and the home takes such
a request into the region's ingress FIFO (``REGION_CREDITS`` entries). The
region's credit count follows these rules:

* It is zero after reset.
* It drops to zero in every cycle in which ``region_epoch_o[r]`` differs from its
  value in the cycle before.
* It goes up by one for every cycle in which ``region_credit_o[r]`` is high.
* It goes down by one for every request sent.

When software enables a region, the home changes ``region_epoch_o[r]`` and then
sends exactly ``REGION_CREDITS`` credit pulses. ``region_credit_o[r]`` is low in
the cycle in which the new epoch first appears, so no pulse of the new epoch is
lost to the reset of the count. While the region is active, the home sends one
further pulse for every request that leaves the FIFO, at the earliest in the
cycle after the request arrived. The home sends no pulse while the region is
quiescing, isolated or failed, and pulses still owed when the region leaves the
active state are never sent. The isolation that ends a quiesce changes
``region_epoch_o[r]`` too and sends no pulse, so from then on the region holds no
credit until the next enable. The region's count is already zero in the cycle
in which the new epoch first appears, so a request presented in that cycle
breaks these rules and is dropped. A region that follows these rules never holds more
than ``REGION_CREDITS`` credits.

The home keeps its own count of the credits each region holds, which software
reads in the region's ``CREDIT_COUNT`` register. A request that passes the gate
and epoch checks (see Checks at the port) enters the FIFO only if this count is
above zero and the FIFO has room. Otherwise it is dropped, counted in
``DROP_CREDIT``, logged as ``ERR_NO_CREDIT`` and never answered. The home's count
changes as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Home's count
   * - Reset
     - 0
   * - The cycle in which an enable gives ``region_epoch_o[r]`` a new value
     - ``REGION_CREDITS``, whatever it was before
   * - A request that passes the gate, epoch and credit checks and enters the FIFO
     - down by one
   * - A request dropped at the gate, for a stale epoch or for want of a credit
     - unchanged
   * - A credit pulse for a request that left the FIFO
     - up by one
   * - One of the ``REGION_CREDITS`` pulses sent after an enable
     - unchanged, because the count was loaded full
   * - The quiesce command, and the whole quiesce
     - unchanged, apart from the requests that enter the FIFO
   * - The cycle in which the isolation that ends a quiesce gives ``region_epoch_o[r]`` a new value, and every cycle while the region is isolated
     - 0
   * - The cycle in which the region fails, and every cycle while it is failed
     - 0

Every change takes effect at the end of the cycle of its event, except the load
at an enable and the zero at an isolation or a failure, which already hold in the
cycle of the event. A request that arrives in cycle ``t`` is checked against the
count as it stands in cycle ``t``, before the changes of that cycle are applied. A credit
pulse sent in cycle ``t`` therefore does not pay for a request that arrives in
cycle ``t``, so with the count at zero that request is dropped and the count is 1
from cycle ``t + 1``.

The home's count is never below the count of a region that follows the rules,
so such a region never has a request dropped for want of a credit. It is above
the region's own count only while pulses sent after an enable are still owed,
or during a quiesce that began before all of them were sent. The count, the
FIFO's entries and the pulses owed for requests that left the FIFO together
never exceed ``REGION_CREDITS``. A request that finds the count above zero
therefore always finds room in the FIFO, and a request dropped because the FIFO
is full also finds the count at zero.

A quiescing region can use only the credits that the home counted at the quiesce
command, because no pulse is sent and no count is added while it quiesces. So at
most ``REGION_CREDITS`` requests of the region enter the home after the command.
From the quiesce command on, a credit that the region holds pays for one request
until the isolation, and the isolation takes back every credit still held.

Epoch
~~~~~

``region_epoch_o[r]`` is the region's current epoch. It is 0 after reset. Every
enable and the isolation that ends every quiesce set it to the next value modulo
4, and a failure leaves it unchanged. The first enable gives 1, the isolation
that ends its quiesce gives 2 and the next enable 3. Every region-to-home
request, response and data beat must carry the current epoch in its ``epoch``
field. A message whose epoch differs is dropped at the port (see Errors). The
host's ``epoch`` fields are ignored.

Data beats
~~~~~~~~~~

The home sends beat 0 and then beat 1 of a line on a port's data channel, with
no other beat between them. Both beats carry the same ``txn_id``, ``trk_id``,
``grant`` and ``error``.

Inbound beats of one line may arrive in either order and may interleave with
beats of other lines. A response and its data beats may arrive in either order.
A transaction waits for both beats and its response, however they are ordered.
Each beat carries the ``trk_id`` that asked for it and its ``beat`` number.

Memory port
~~~~~~~~~~~

The home issues at most 48 reads (``MEM_READS``) at once, each under a different
ARID, and reuses an ARID only after both R beats of its read have arrived. The
memory controller may interleave R beats of different IDs, and must return the
two beats of one ID in order. All writes use AWID 0, so their B responses return
in AW order. W beats follow AW order, and both beats of one write are sent
before any beat of the next.

Ordering and conflicts
----------------------

Order on one line
~~~~~~~~~~~~~~~~~

Requests are taken by the ingress arbiter, one per cycle, round-robin over the
five request sources (the four region FIFOs and the host port). Each source is
taken in the order its requests arrived. Requests to one line complete in the
order the arbiter takes them, with no retry. The home starts the next
transaction on a line only when the previous one has ended, which for a read or
a clean-unique includes the requester's acknowledge.

The order in which requests from different ports to one line are taken is free.
The outcome of two ports meeting on one line is always that of one of the two
orders, and a testbench must accept either. Two requests from one port to one
line are served in the order that port sent them.

Answers to requests for different lines may leave in any order, on one port or
across ports. On one port, the two data beats of a line are never split by other
beats, and the answers to one line follow the order above.

Snoop order
~~~~~~~~~~~

A snoop or recall of a line is never sent to a requester before the previous
transaction on that line has ended. In particular, a requester never receives a
snoop or recall of a line whose read it has not yet acknowledged, so the data of
its read always comes first.

The home sends a requester at most one snoop or recall of a line at a time. It
sends the next only after the answer and any data beats of the previous one
have arrived.

Meeting cases
~~~~~~~~~~~~~

The cases below are every way in which two requests, a request and a snoop, or a
request and a full resource can meet. Where the outcome depends on which request
the arbiter takes first, both outcomes are listed and either is correct.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Outcome
   * - Writeback crossing a snoop or recall
     - The requester has sent ``OP_WRITEBACK`` for a line and then receives a snoop or recall of it, issued for a request taken earlier. The requester still holds the line while its writeback is unanswered, so it answers ``RSP_SNP_ACK_DATA`` with the line's data and invalidates it. The home writes that data to memory. When the writeback's turn comes, the requester no longer holds the line, and the writeback gets the stale answer (``RSP_COMP``, ``GRANT_NONE``, no data request). If the arbiter took the writeback first, it completes normally with a data request, and the later request finds the line untracked and sends no snoop.
   * - Evict crossing a snoop or recall
     - The requester answers the snoop with ``RSP_SNP_ACK`` and invalidates the line. The evict later gets ``RSP_COMP`` with ``GRANT_NONE``.
   * - Clean-unique crossing a snoop
     - The host holds a line Shared and has sent ``OP_CLEAN_UNIQUE``. A snoop of the line for an earlier request arrives, and the host answers ``RSP_SNP_ACK`` and invalidates it. When the clean-unique's turn comes the host is no longer present, so the home answers with two data beats and ``GRANT_UNIQUE``. The host must accept data for a clean-unique, and acknowledges it as usual.
   * - Filter victim whose owner is writing it back
     - A region owns line V and sends ``OP_WRITEBACK`` for it, while an allocation in V's set moves V into the victim buffer. If the writeback's decision came first, the line is no longer owned, V is not a victim and the writeback completes normally. Otherwise the writeback waits on the victim slot, the home recalls V, and the region answers with the data of its pending writeback. The home writes the data to memory, frees the slot, and then answers the writeback as stale. Memory holds the region's data in both orders.
   * - Write-partial to a host-Modified line
     - The home snoops the host and waits for its answer and data before it sends ``RSP_COMP_DATAREQ``. The region's bytes are placed over the host's line, so the requester's bytes land last. Memory receives the merged line with every byte strobed.
   * - Write-partial to a region-owned line
     - The same, with a recall of the owner in place of the snoop. If the owner is the writer itself, it is recalled too, and its recall data is overlaid by its own partial write.
   * - Write-partial to an untracked line
     - No snoop. The data request is sent at once, and memory is written with WSTRB equal to the byte enables. Bytes not enabled keep their memory value.
   * - Two ports on one line
     - Served in the arbiter's order, as above. For example, a host ``OP_READ_UNIQUE`` and a region ``OP_READ_OWN`` of one line leave the line either with the region (the host's copy was snooped) or with the host (the region's copy was recalled), and the data each receives is that of the other's writes if the other went first.
   * - Read-own of a line owned by the requester
     - This happens only if the region broke an obligation, for example by dropping an owned line without an evict. The home recalls the requester, which answers as it holds the line, and then grants the line again.
   * - Back-to-back lookups of one set
     - Lookups of one set in consecutive cycles behave as if each ran alone after the one before. A lookup of a line that the previous lookup's allocation has just made a victim waits for that victim's recall, exactly as if the victim had been in the victim buffer for longer.
   * - A request for a line in the victim buffer
     - The request waits until the victim's recall or snoop has finished, then looks up again and finds the line untracked. Other requests to the line keep their order behind it.
   * - Victim buffer full
     - See the victim bound below. No request is refused, and none waits longer than the bound.
   * - Ingress full
     - When requests and walk transactions hold ``REQUEST_LIMIT`` (48) tracker entries, or the only free entry goes to a waiting victim, the arbiter takes no request. The host port holds ``host_req_ready_o`` low and region requests wait in their FIFOs, whose credits are not returned until they leave. No request is lost or reordered within its port. Answers, snoop answers and data keep flowing, so trackers always free up.
   * - Region request and credit return in one cycle
     - The request is checked against the home's credit count before the pulse of that cycle is added. With the count at zero the request is dropped as ``ERR_NO_CREDIT``, and the pulse still adds one from the next cycle.
   * - Writeback buffer full
     - A transaction that must write memory waits for a buffer entry before it ends, and the line stays locked, so later requests to it wait too. Reads of other lines are not held up. The completion of a writeback, which is its data request, does not wait for the buffer.
   * - Read after write
     - A read of a line that has a write in the writeback buffer, or issued on AW without its B, is held until that write's B has arrived. At the port, no AR for a line is issued while an AW of that line waits for its B, and a read always returns the data of every write to the line that came before it in the line's order. The memory controller may order reads and writes of different lines freely.
   * - Write after read
     - The home may issue a write of a line while a read of it is still outstanding only when no byte of that read is still needed, because full-line snoop or recall data has replaced it. The memory controller may order the two either way.

Victim bound
~~~~~~~~~~~~

The snoop filter and its victim buffer together hold every line the host or a
region holds. An allocation in a full set moves the set's pseudo-LRU entry into
one of the ``NUM_VICTIMS`` (24) victim slots, and the home recalls or snoops that
line. A victim slot is held from the decision that fills it until the victim's
recall or snoop has finished. This time is the slot hold time.

A victim runs on one of the ``NUM_TRACKERS`` (64) tracker entries, which requests,
walk transactions and victims share. Requests and walk transactions together
hold at most ``REQUEST_LIMIT`` (48) entries, so the other ``VICTIM_RESERVE`` (16)
are free or hold victims. 48 is the number of memory reads in flight, and a
reserve for every slot would leave requests only 40 entries. A victim that is
made while no entry is free waits in a victim-start queue, which receives every
freed entry before new requests and walk transactions do. The slot hold time
therefore has two parts:

* The start wait, from the decision that fills the slot to the start of the
  victim on an entry. A victim joins the queue only when every entry is taken,
  so at least 16 victims are running and at most 8 are queued. Each running
  victim hands its entry to the queue head one cycle after it frees its slot, so
  the start wait is at most one run time plus one cycle.
* The run time, from the start to the free of the slot. The victim first waits
  for the transaction already decided on its line (at most one) to end, then
  recalls or snoops the line and writes dirty data to memory.

When every slot is taken, an allocating request joins an allocation FIFO. A
freed slot goes to the FIFO's head, and while the FIFO is not empty every other
allocation joins its tail, so no allocation starves. A request at FIFO position
``p`` (the head is 1) gets a slot within ``ceil(p / NUM_VICTIMS)`` slot hold
times. Only requests allocate filter entries, so ``p`` is at most
``REQUEST_LIMIT`` (48) and the FIFO wait is at most 2 slot hold times. A
request whose own line is a victim first waits for that victim, which takes at
most one slot hold time, and may then have to join the FIFO. The wait caused by
victims is therefore at most 3 slot hold times for any request.

The allocation FIFO has ``ALLOC_FIFO_DEPTH`` (64) entries, which holds every
request that can wait for a slot while no region fails. A request of a region
that fails is cancelled in place, and its entry leaves the FIFO only when it
reaches the head, one per cycle, while its tracker entry is reused at once. With
a live request at the head, up to 47 cancelled entries and up to 48 new requests
can then be queued, and after a second failure more. No depth covers every
sequence of failures, so a request that finds the FIFO full is sent back with
no action and looks up again. The victim bound below does not apply while
cancelled entries are queued, because a region that fails has broken its
conditions.

The run time is bounded when the requesters and memory behave as in the
overflow test: the memory model answers reads and writes after 60 cycles and
accepts one AR, one AW and one W beat per cycle, every requester answers a
snoop or recall within 16 cycles and acknowledges data within 16 cycles, and no
requester holds a ready low for more than 4 cycles at a time, so that a port
takes at least one transfer in every 5 cycles. The terms of the run time are:

.. list-table::
   :header-rows: 1
   :widths: 60 15 25

   * - Step of a victim's run
     - Cycles
     - Reason
   * - The decided transaction's memory read, behind 47 others on R
     - 156
     - 60 + 2 x 48 beats
   * - The same read held for a write of its line (16 buffered lines on W, then B)
     - 92
     - 2 x 16 + 60
   * - Its answer behind 47 others on the requester's port
     - 480
     - 48 x 2 beats x 5
   * - The requester's acknowledge
     - 16
     -
   * - The victim's snoop or recall behind 23 others on the port, its answer and data
     - 140
     - 24 x 5 + 16 + 4
   * - The copy to the writeback buffer behind 16 buffered lines
     - 34
     - 2 x 16 + 2
   * - The end, granted once a cycle among 24 victims, and the free
     - 25
     -
   * - Total
     - 943
     -

The run time is stated as at most 1,000 cycles, which leaves the remaining
cycles for the registered hand-offs between these steps. The slot hold time is
then at most 2,001 cycles (a start wait of at most 1,001 and a run of at most
1,000) and the wait caused by victims at most 6,003 cycles for any request.

The figures are timed inside ``cha_top`` on the signals between the tracker and
the snoop filter. The slot hold time of a slot runs from the cycle
``sf_trk_vic_valid_c6`` names it to the cycle ``trk_sf_vic_free_valid_q`` frees
it. A request's wait caused by victims runs from each decision for its tracker
entry with ``park`` or ``alloc_wait`` set, or that sends it back with no action,
to that entry's next decision, and the waits of one request, from the
allocation of its entry to its end, are added up. A bound checker times the start wait, the run time, the slot hold time and
the wait caused by victims in every top-level test and reports the largest of
each at the end. In the overflow tests, which keep to the conditions above, it
fails the test if any of them exceeds its figure.

Errors
------

Checks at the port
~~~~~~~~~~~~~~~~~~

Every request is checked in the order below, and the first failing check decides
what happens. Region responses and data beats go through the first two checks
only.

.. list-table::
   :header-rows: 1
   :widths: 6 28 22 44

   * - Order
     - Condition
     - Log code
     - What the requester sees
   * - 1
     - region isolated or failed
     - ``ERR_ISOLATED``
     - nothing; the message is dropped and ``DROP_ISOLATED`` counts it
   * - 2
     - region message whose ``epoch`` differs from ``region_epoch_o``
     - ``ERR_STALE_EPOCH``
     - nothing; the message is dropped and ``DROP_STALE`` counts it
   * - 3
     - region request while the home counts no credit for the region, or while the region's FIFO is full
     - ``ERR_NO_CREDIT``
     - nothing; the request is dropped and ``DROP_CREDIT`` counts it
   * - 4
     - ``addr[7:6]`` differs from ``instance_id_i``
     - ``ERR_INSTANCE``
     - error answer
   * - 5
     - opcode not legal for the port
     - ``ERR_OPCODE``
     - error answer
   * - 6
     - region request whose line is in no enabled window
     - ``ERR_WINDOW``
     - error answer

The first three checks are made in the cycle the request arrives, and a
request that fails one of them never enters the FIFO. The others are made when
the request leaves the FIFO or the host port register. A dropped region response
or data beat is taken (its ready is high as usual), so a region that keeps
sending while isolated does not stall. A dropped request returns no credit and
does not change the home's credit count.

The error answer depends only on the opcode. For ``OP_READ_SHARED``,
``OP_READ_UNIQUE``, ``OP_READ_OWN`` and every opcode without a name (``OP_NONE``
and values 8 to 15), it is two data beats with ``error`` set, ``grant``
``GRANT_NONE``, every ``poison`` bit set and ``data`` zero. For
``OP_CLEAN_UNIQUE``, ``OP_WRITEBACK``, ``OP_EVICT`` and ``OP_WRITE_PARTIAL``, it is
``RSP_COMP`` with ``error`` set and ``GRANT_NONE``. Either carries the request's
``txn_id`` and a ``trk_id``. No acknowledge follows an error answer, and a request
that gets one touches neither the filter nor memory and sends no snoop. An error
answer is not ordered with other requests to the same line.

A region window is a range of line addresses from its base to its limit, both
included. A region request passes the window check if its line lies in window 0
with ``WIN_ENABLE[0]`` set or in window 1 with ``WIN_ENABLE[1]`` set. The windows
are those latched at the last enable.

Unexpected messages
~~~~~~~~~~~~~~~~~~~

A response or data beat that passes the port checks but that no transaction
expects from that port is taken, dropped, logged and counted in
``DROP_UNEXPECTED``. It changes no state. The cases are:

* An ``RSP_ACK`` for a tracker that is not waiting for an acknowledge from that
  port.
* An ``RSP_SNP_ACK`` or ``RSP_SNP_ACK_DATA`` for a tracker with no snoop or recall
  outstanding to that port, or a second answer to one snoop. A snoop or recall is
  outstanding from the cycle after the port accepts it (``host_snp_valid_o`` and
  ``host_snp_ready_i``, or the region's pair, high), so an answer to one that still waits at the port is
  unexpected, and so are data beats sent for it.
* A response opcode other than ``RSP_ACK``, ``RSP_SNP_ACK`` and
  ``RSP_SNP_ACK_DATA``.
* A data beat for a tracker that has asked that port for no data, or a second
  beat with a beat number already received.

Unexpected responses are logged as ``ERR_UNEXP_RSP`` and unexpected data as
``ERR_UNEXP_DATA``. A snoop or recall answered with ``RSP_SNP_ACK`` is complete,
and data beats sent for it afterwards are unexpected.

Memory errors and poison
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Event
     - Log code
     - Effect
   * - RRESP not OKAY on either beat of a read
     - ``ERR_MEM_RRESP``
     - The requester receives the line with every poison bit set. ``IRQ_STATUS`` bit 18 is set. A line the same transaction writes to memory keeps its own poison bits.
   * - RPOISON set on a beat
     - ``ERR_MEM_POISON``
     - The poison bits enter the data buffer with the memory data and pass to the requester.
   * - BRESP not OKAY
     - ``ERR_MEM_BRESP``
     - Logged with the line address, and ``IRQ_STATUS`` bit 18 is set. No requester sees it.

Every place that holds data (the data buffer, the writeback buffer when it merges
a write into a buffered line, and therefore memory) applies one rule to each
64-bit word. A poisoned write sets the word's poison bit. A write that is not
poisoned clears the bit only if it writes all eight bytes of the word, and
otherwise leaves it as it was. A word with no byte enabled is not written, but a
poison bit set for it still sets the word's poison bit. Memory data fills only bytes that no requester,
snoop or recall data has written, and brings its RPOISON bit into every word it
fills. This holds also when memory data and requester, snoop or recall data for
one line and beat reach the home in the same cycle (for example a recall
answered with the same latency as the memory read): the line ends as if the
other data had arrived first. A testbench memory model must keep poison per word with the same rule,
applied with WSTRB and WPOISON.

Data from a requester may be poisoned. It is kept and passed on under the same
rule.

Region timeout and failure
~~~~~~~~~~~~~~~~~~~~~~~~~~

A transaction waits on a region when it needs the region's recall answer or
recall data, the region's write data after a data request, or its acknowledge
after data or a completion with a grant, and also while a message to the region
waits for the region to accept it. Each such wait runs the region's timer, which
expires after ``TIMEOUT`` cycles. Each wait is timed on its own from its start,
and no other traffic restarts it. A recall is timed from the cycle it is
presented, and a response or data beat from the cycle it enters the port's
outbound queue or finds that queue full, so one queued behind others is timed
before it is presented. While the region holds a response or data beat with its
ready low, one more timer runs on the two channels together, from the first such
cycle to a cycle in which neither is held. When a message is presented to an otherwise
idle region port in cycle ``t`` and the region never answers it, the timer
expires in a cycle between ``t + TIMEOUT`` and ``t + TIMEOUT + 8``. The host has
no timeout.

When a timer expires the region fails in that same cycle, and the following
happens:

* ``STATE`` reads failed, ``IRQ_STATUS`` sets the region's failed bit and the log
  records ``ERR_TIMEOUT`` with the region's port number.
* The region's input gate closes, so every message from the region in the expiry
  cycle or later is dropped, counted in ``DROP_ISOLATED`` and logged as
  ``ERR_ISOLATED``.
* Every message queued for the region, including recalls, is discarded, and its
  outputs go idle within 2 cycles (all ``valid`` low, no credit pulses). The
  home's credit count of the region is 0.
* The region's requests that have not yet been decided are cancelled and get no
  answer.
* Every transaction waiting on the region is resolved as listed below, so other
  requesters get their answers.
* The filter walk scrubs every entry that names the region.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Transaction at the failure
     - Resolution
   * - Another requester's request (or a victim or walk transaction) waiting on a recall of the region
     - The line is lost. It is written to memory with every poison bit set, and a waiting requester receives it with every poison bit set, its usual grant and ``error`` clear, and acknowledges as usual.
   * - The region's writeback as owner, with its data not complete
     - The region held the line, so it is lost and is written to memory with every poison bit set.
   * - The region's write-partial after the region took its data request, with data not complete
     - The line is written to memory with every poison bit set, because part of the write may be missing.
   * - The region's read-own after the region took at least one data beat
     - The region held the line, so it is lost. It is written to memory with every poison bit set and is no longer owned.
   * - The region's read-own before the region took any data beat, or its write-partial before the region took the data request
     - Its snoops and recalls finish, any data they collected is written to memory with its own poison bits, the region's ownership is cleared, and the region gets no answer. Nothing is poisoned, because the region never held the line.
   * - Any other transaction of the region (an evict or a stale writeback whose completion is queued)
     - It ends, and its queued answer is discarded.
   * - A request that later meets a line still owned by the failed region
     - Treated as lost without a recall: memory is written with every poison bit set and the requester receives poisoned data.

A write-partial of another region that waited on the recall is then asked for
its data as usual, and its bytes are placed over the poisoned line under the
poison rule, so only the words it writes in full lose their poison.

A lost line is written to memory with WSTRB all ones and WPOISON all ones, so
no stale byte of it stays readable.

Only lines that the region owned can be lost. Since the home cannot tell a clean
owned line from a dirty one, every line the region owned at the failure is
written with poison, either by the scrub or by the first request that meets it.
Host reads of a lost line return poison and never stale data, until a later
write replaces whole words.

The region is fenced once its gate is closed and no transaction waits on it. This
is reached within ``TIMEOUT + 1,000`` cycles of the start of the wait that
expired. A testbench observes it as the cycle by which the failed bit reads 1 and
every request of another requester that waited on the region has had its answer
presented. The scrub may take longer, and sets the region's scrub-done bit in
``IRQ_STATUS`` when every set has been walked and every lost line written. The
requests of other regions are never lost or answered twice because of the
failure.

A region message that arrives in the expiry cycle, such as a late writeback's
data or a late recall answer, is dropped with the others. The transaction it
would have completed is resolved as in the table, so the outcome is clean and
counted. A message taken in the 5 cycles before the expiry cycle completes its
transaction as usual, and the region still fails.

Regions
-------

States
~~~~~~

Each region has one of four states, read from its ``STATE`` register with the
``cha_region_state_e`` encoding.

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - State
     - Value
     - Behaviour at the region's port
   * - isolated
     - 0
     - Every input is dropped and counted. Outputs are idle, no credits are returned and the home counts none for the region. Entered at reset and when a quiesce completes, which moves ``region_epoch_o`` to the next epoch.
   * - active
     - 1
     - Normal operation. Credits are returned as requests leave the FIFO.
   * - quiescing
     - 2
     - Inputs are taken and requests sent with held credits are answered, but no credit is returned. The home recalls every line the region owns.
   * - failed
     - 3
     - As isolated. Entered when a timer on the region expires. Its owned lines are scrubbed with poison.

Commands
~~~~~~~~

Software writes a region's ``CMD`` register to act on it. The command acts at the
end of the APB access cycle, so ``STATE`` and ``region_epoch_o`` show the new
values from the next cycle. A command that does not act in the current state is
ignored without an error.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Command
     - Acts in
     - Effect
   * - enable (bit 1)
     - isolated, or failed with its scrub done
     - The home latches the region's window registers, sets ``region_epoch_o`` to the next epoch modulo 4, loads its credit count with ``REGION_CREDITS``, moves to active and sends ``REGION_CREDITS`` credit pulses.
   * - quiesce (bit 0)
     - active
     - The home moves to quiescing and stops returning credits from the next cycle.

To load a new accelerator, software quiesces the region, waits for its
quiesce-done interrupt, writes the new windows and enables it. Window registers
may be written in any state and take effect only at the next enable. A region
that failed is enabled in the same way once its scrub-done bit is set. An enable
of a failed region before its scrub is done is ignored.

Quiesce
~~~~~~~

After the quiesce command, the home keeps taking the requests that the region
sends with credits it still holds (at most ``REGION_CREDITS``) and answers them,
up to the isolation, which takes back every credit still held (see Region
credits). Requests beyond the home's credit count are dropped as at any other
time.
Once none of the region's requests is left in the home, it walks all 512 filter
sets once and recalls every line the region owns. The region must keep answering
recalls, acknowledging data and accepting completions until it is isolated.

A read-own that the region sends after the walk has started is answered as
usual, and the home then recalls its line. The recall is sent only after the
region's completion acknowledge of that read-own has been taken, and only if the
region still owns the line at that point. If another requester's request to the
line was queued behind the read-own, either that request or the home's own
recall transaction may come first on the line, and the order is free. The region
sees exactly one recall of the line either way, and when the home's recall comes
first the other request then reads the line from memory. The same holds for a read-own to a set that the walk has
not reached yet, and the region then sees one recall of the line, after its
acknowledge. The walk does not start a second pass for these lines, so each
read-own adds at most one recall round trip to the drain.

While the other requesters are running, the walk takes at most about half of
the snoop filter's lookups and leaves the rest to them, so a drain under load
takes longer than one with the other requesters idle. ``WALK_LIMIT`` caps the recalls in flight in both
cases.

The region becomes isolated only when all of the following hold:

* Its ingress FIFO and the ingress stages hold none of its requests, none enters
  the FIFO in that cycle, and no tracker holds a request from it.
* The walk has covered every set since the region joined it, and every
  transaction the walk spawned has ended.
* No victim slot names the region.
* No transaction waits on a message to or from the region.
* Every line the region gained by a read-own after the walk started has been
  recalled as described above, or taken by another requester.
* Its outbound response, data and snoop queues are empty.

The region therefore owns no line when it is isolated, and no message for it is
left queued. A region that fails while such recalls are pending has its lines
scrubbed as for any failure, and the pending recalls act as scrubs of their
lines. Its timer runs on every wait during the quiesce, including queued
outbound messages that it does not accept, so a region that stops working while
quiescing fails instead of being isolated. In the cycle it is isolated, its gate
closes, ``region_epoch_o[r]`` moves to the next epoch and ``IRQ_STATUS`` sets its
quiesce-done bit. Because the isolation waits for a cycle in which no request of
the region enters the FIFO, every request sent with a held credit before the
new epoch appears is taken and answered.

A second region can start a quiesce while the first is being walked. It joins
the walk at the first set not yet read and finishes when the walk comes back
round to that set. A timeout of one region while another is mid-drain fails the
first and leaves the other's drain running.

At the formal sizes with two line addresses, every ready high, every requester
answering in the cycle after it takes a message and memory in the cycle after
each request, ``irq_o`` must rise within 80 cycles of the access phase of the
``CMD`` quiesce write, with the quiesce-done interrupt enabled. This applies to
an idle region and to a region that owns one of the two lines and has a
write-partial of it and a read-own of the other in flight at the command. The proof
``quiesce`` of ``make formal-deep`` is written for this bound, and the test plan
(Formal properties) gives its status.

Epoch wraparound
~~~~~~~~~~~~~~~~

A quiesce and the enable after it move the epoch on by two modulo 4, one at the
isolation and one at the enable, and an enable after a failure moves it on by
one. After two reloads the epoch returns to a value used before, which is safe
because a region zeroes its credits and the home has dropped and discarded every
message of the previous epoch. From the cycle after the enable write, a message
that carries any epoch other than the current one is dropped.

Registers
---------

The registers are 32 bits wide on the APB4 port, at the byte offsets below.
``PREADY`` is always high, so every access takes two cycles. A read returns the
values that the registers hold in its setup cycle. Reads have no side
effects. Bits not listed read as 0 and ignore writes. A write changes only the
bytes whose ``PSTRB`` bit is set, and a write-one-to-clear clears only bits in
those bytes. ``CMD`` acts only if ``PSTRB[0]`` is set, and any write to
``ERRLOG_POP`` pops. ``PSLVERR`` is raised for an access to an unmapped offset,
for a write to a read-only register and for a ``CMD`` write with both quiesce
and enable set while ``PSTRB[0]`` is set, and such a write changes nothing.
Reading a write-only register returns 0 without an error. Region blocks for
regions that do not exist are unmapped, and their ``IRQ_STATUS`` and
``IRQ_ENABLE`` bits read as 0 and ignore writes.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43480001
     - [31:0] block identifier and version
   * - 0x004
     - ``CONFIG``
     - RO
     - 0x00018404
     - [3:0] regions (``NUM_REGIONS``), [11:4] trackers (``NUM_TRACKERS``), [19:12] victim slots (``NUM_VICTIMS``)
   * - 0x010
     - ``TIMEOUT``
     - RW
     - 4096
     - [23:0] region timeout in cycles; must not be 0
   * - 0x014
     - ``WALK_LIMIT``
     - RW
     - 16
     - [4:0] most walk transactions in flight; 0 acts as 1 and values above 16 act as 16
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [3:0] quiesce done per region, [7:4] region failed per region, [11:8] scrub done per region, [16] error logged, [17] log overflow, [18] memory error
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x030
     - ``ERRLOG_STATUS``
     - RO
     - 0
     - [7:0] records held (0 to 16), [31:16] records lost because the log was full, saturating at 0xFFFF
   * - 0x034
     - ``ERRLOG_INFO``
     - RO
     - 0
     - head record: [3:0] code (``cha_err_e``), [6:4] port, [23:16] ``txn_id``, [31] valid
   * - 0x038
     - ``ERRLOG_ADDR_LO``
     - RO
     - 0
     - head record address [31:0]
   * - 0x03C
     - ``ERRLOG_ADDR_HI``
     - RO
     - 0
     - [15:0] head record address [47:32]
   * - 0x040
     - ``ERRLOG_POP``
     - WO
     - \-
     - any write removes the head record; a write to an empty log does nothing
   * - 0x044
     - ``DROP_UNEXPECTED``
     - RO
     - 0
     - [31:0] responses and data beats logged as ``ERR_UNEXP_RSP`` or ``ERR_UNEXP_DATA``, saturating

.. list-table:: Region registers, at 0x100 + 0x40 * r for region r
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - ``STATE``
     - RO
     - 0
     - [1:0] state (``cha_region_state_e``), [5:4] epoch
   * - +0x04
     - ``CMD``
     - WO
     - \-
     - [0] quiesce, [1] enable; both set is refused with ``PSLVERR``
   * - +0x08
     - ``WIN0_BASE_LO``
     - RW
     - 0
     - [31:6] window 0 base address [31:6]; [5:0] read as 0
   * - +0x0C
     - ``WIN0_BASE_HI``
     - RW
     - 0
     - [15:0] window 0 base address [47:32]
   * - +0x10
     - ``WIN0_LIMIT_LO``
     - RW
     - 0
     - [31:6] window 0 limit address [31:6], the last line included; [5:0] read as 0
   * - +0x14
     - ``WIN0_LIMIT_HI``
     - RW
     - 0
     - [15:0] window 0 limit address [47:32]
   * - +0x18
     - ``WIN1_BASE_LO``
     - RW
     - 0
     - as ``WIN0_BASE_LO`` for window 1
   * - +0x1C
     - ``WIN1_BASE_HI``
     - RW
     - 0
     - as ``WIN0_BASE_HI`` for window 1
   * - +0x20
     - ``WIN1_LIMIT_LO``
     - RW
     - 0
     - as ``WIN0_LIMIT_LO`` for window 1
   * - +0x24
     - ``WIN1_LIMIT_HI``
     - RW
     - 0
     - as ``WIN0_LIMIT_HI`` for window 1
   * - +0x28
     - ``WIN_ENABLE``
     - RW
     - 0
     - [0] window 0 enabled, [1] window 1 enabled
   * - +0x2C
     - ``CREDITS``
     - RO
     - 8
     - [3:0] credits a region gets at enable (``REGION_CREDITS``)
   * - +0x30
     - ``DROP_STALE``
     - RO
     - 0
     - [31:0] requests, responses and data beats dropped for a stale epoch, saturating
   * - +0x34
     - ``DROP_ISOLATED``
     - RO
     - 0
     - [31:0] requests, responses and data beats dropped while isolated or failed, saturating
   * - +0x38
     - ``DROP_CREDIT``
     - RO
     - 0
     - [31:0] requests dropped because the region held no credit or its FIFO was full, saturating
   * - +0x3C
     - ``CREDIT_COUNT``
     - RO
     - 0
     - [3:0] credits the home counts the region as holding

Interrupt
~~~~~~~~~

A status bit is set by its event and cleared by writing 1 to it. An event in the
same cycle as the clearing write leaves the bit set. ``irq_o`` is the OR of every
status bit whose enable bit is set. It rises within 2 cycles of the event (3 for
bit 18) or of the enabling write, and falls within 2 cycles of the write that clears the last
enabled bit.

.. list-table:: Status events
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Set when
   * - [3:0]
     - the region becomes isolated at the end of a quiesce
   * - [7:4]
     - the region fails on a timeout
   * - [11:8]
     - the scrub of a failed region has walked every set and written every lost line
   * - [16]
     - a record enters the error log
   * - [17]
     - a record is lost because the log is full
   * - [18]
     - a memory read or write returns an error response

Error log
~~~~~~~~~

The error log is a FIFO of 16 records. ``ERRLOG_INFO``, ``ERRLOG_ADDR_LO`` and
``ERRLOG_ADDR_HI`` show the oldest record, ``ERRLOG_INFO`` bit 31 says whether
there is one, and a write to ``ERRLOG_POP`` removes it. Every error event makes
exactly one record. A record that finds the log holding 16 records is not stored,
and instead adds 1 to ``ERRLOG_STATUS[31:16]``, which saturates at 0xFFFF. A
record that enters the log sets ``IRQ_STATUS`` bit 16, and a record that is lost
sets bit 17.

Records travel to the log on lanes, one record per lane per cycle, and the log
stores the records of every lane in the same cycle. No record waits on the way,
so none is lost however many events happen at once, and no port is stalled by
errors. Records that reach the log in the same cycle enter it in the lane order
below. When the log has room for fewer of them than arrive, the first ones in
that order are stored and the rest are counted as lost.

.. list-table:: Lanes, in the order of records of one cycle
   :header-rows: 1
   :widths: 8 46 46

   * - Order
     - Lane
     - Events
   * - 1
     - request check
     - ``ERR_WINDOW``, ``ERR_INSTANCE`` and ``ERR_OPCODE`` of the request that wins the ingress arbitration
   * - 2
     - region request, one lane per region, region 0 first
     - ``ERR_STALE_EPOCH``, ``ERR_ISOLATED`` and ``ERR_NO_CREDIT`` of a region request
   * - 3
     - port response, one lane per port, port 0 first and the host last
     - ``ERR_STALE_EPOCH`` and ``ERR_ISOLATED`` of a region response, and ``ERR_UNEXP_RSP`` of a response whose ``trk_id`` is 64 or more
   * - 4
     - port data, one lane per port, port 0 first and the host last
     - ``ERR_STALE_EPOCH``, ``ERR_ISOLATED`` and ``ERR_UNEXP_DATA`` of a data beat
   * - 5
     - tracker
     - ``ERR_UNEXP_RSP`` of an ``RSP_ACK`` or of an opcode that no requester may send
   * - 6
     - snoop engine
     - ``ERR_UNEXP_RSP`` of a snoop or recall answer
   * - 7
     - memory read
     - ``ERR_MEM_RRESP`` and ``ERR_MEM_POISON``
   * - 8
     - memory write
     - ``ERR_MEM_BRESP``
   * - 9
     - timeout, one lane per region, region 0 first
     - ``ERR_TIMEOUT``

The records of one lane enter the log in the order of their events. Every record
enters the log, and is counted in ``ERRLOG_STATUS``, at most 5 cycles after its
event, which is the cycle in which the region request is presented, the
response or data beat is taken at the port, the request wins the ingress
arbitration, the R or B beat is taken, or the region fails. Records of events on
different lanes that lie fewer than 5 cycles apart may therefore enter in either
order, apart from the lane order of records that arrive in one cycle.

.. list-table:: Record fields
   :header-rows: 1
   :widths: 22 20 16 24 18

   * - Code
     - Event
     - Port
     - Address
     - ``txn_id`` field
   * - ``ERR_WINDOW``, ``ERR_INSTANCE``, ``ERR_OPCODE``
     - request
     - request's port
     - request ``addr`` as sent
     - request's ``txn_id``
   * - ``ERR_STALE_EPOCH``, ``ERR_ISOLATED``, ``ERR_NO_CREDIT``
     - region request
     - region's port
     - request ``addr`` as sent
     - request's ``txn_id``
   * - ``ERR_STALE_EPOCH``, ``ERR_ISOLATED``
     - region response or data beat
     - region's port
     - 0
     - message's ``trk_id``
   * - ``ERR_UNEXP_RSP``
     - response with ``trk_id`` of 64 or more
     - message's port
     - 0
     - message's ``trk_id``
   * - ``ERR_UNEXP_RSP``
     - ``RSP_ACK`` or another opcode that is not a snoop answer
     - message's port
     - line address of the transaction that holds tracker ``trk_id``, or 0 if the tracker is free
     - message's ``trk_id``
   * - ``ERR_UNEXP_RSP``
     - ``RSP_SNP_ACK`` or ``RSP_SNP_ACK_DATA``
     - message's port
     - line address of the snoop or recall last sent with this ``trk_id`` by the transaction that holds the tracker, or 0 if it sent none
     - message's ``trk_id``
   * - ``ERR_UNEXP_DATA``
     - data beat
     - message's port
     - 0
     - message's ``trk_id``
   * - ``ERR_MEM_RRESP``, ``ERR_MEM_POISON``
     - R beat
     - port of the transaction whose tracker number is the RID
     - line address of the read
     - that transaction's ``txn_id``
   * - ``ERR_MEM_BRESP``
     - B
     - port of the last write merged into the line before its AW
     - line address of the write
     - that write's ``txn_id``
   * - ``ERR_TIMEOUT``
     - region failure
     - region's port
     - 0
     - 0

A transaction of the filter walk or a victim transaction has no requester. Its
records carry ``txn_id`` 0 and the port that it recalls or snoops (the walked
region, or the victim line's owner, or the host for a line that only the host
holds).

A read with an RRESP error is logged once, as ``ERR_MEM_RRESP`` on its first
failing beat. Every other R beat with a poison bit set is logged as
``ERR_MEM_POISON``, once per beat. Every B with an error response is logged.
When several regions fail in the same cycle, each one writes its own
``ERR_TIMEOUT`` record and sets its own failed bit.

The drop counters count messages, not records, and go on counting while the log
is full. ``DROP_STALE`` and ``DROP_ISOLATED`` of a region count every request,
response and data beat of that region dropped for the reason named, one per
message, even when the region sends on all three channels in one cycle.
``DROP_CREDIT`` of a region counts every request of that region logged as
``ERR_NO_CREDIT``. ``DROP_UNEXPECTED`` counts every response and data beat logged as
``ERR_UNEXP_RSP`` or ``ERR_UNEXP_DATA``. Each counter saturates at 0xFFFFFFFF.

Requester obligations
---------------------

The home relies on the following behaviour of its neighbours. A testbench model
of a requester must keep to it, and a violation can hang the port or lose data.

Every requester (host and regions):

* Accepts snoops, recalls, responses and data beats without waiting for any of
  its own requests to progress.
* Answers every snoop or recall exactly once, with the snoop's ``trk_id``, and
  invalidates the line.
* Treats a line whose writeback it has sent but not yet had answered as still
  held, answers a snoop or recall of it with ``RSP_SNP_ACK_DATA`` and the line's
  data, and then expects the stale completion for the writeback.
* Sends snoop and recall data as two beats with ``byte_en`` all ones.
* Sends exactly two data beats with the ``trk_id`` of a ``RSP_COMP_DATAREQ``.
* Sends ``RSP_ACK`` only after it has both data beats of a read, or the completion
  with a grant for a clean-unique, and never after an error answer.
* Is reset together with the home.

The host in addition:

* Sends ``OP_READ_SHARED`` and ``OP_READ_UNIQUE`` only for a line it holds Invalid
  or Shared, ``OP_CLEAN_UNIQUE`` only for a line it holds Shared, ``OP_WRITEBACK``
  only for a line it holds Modified, and ``OP_EVICT`` only for a clean line.
* Accepts data with ``GRANT_UNIQUE`` in answer to a clean-unique.

The host may drop a clean line without an evict. The filter then still shows it
present, and the next snoop is answered with ``RSP_SNP_ACK``.

A region in addition:

* Sends a request only while it holds a credit, counts credits as described in
  Region credits, and sets its count to zero whenever ``region_epoch_o`` changes.
  A request sent without a credit is dropped and logged and gets no answer,
  and the home and the other requesters go on unaffected.
* Sends its current epoch in every request, response and data beat.
* Sends ``OP_READ_OWN`` only for a line it holds Invalid, ``OP_WRITEBACK`` and
  ``OP_EVICT`` only for a line it owns, and ``OP_WRITE_PARTIAL`` for any line.
* Answers every recall, takes every home message and acknowledges data within
  the programmed timeout, or it is failed.
* Starts with every line Invalid when it is enabled after a reload or a failure.

Measured targets
----------------

The targets below are the requirements' figures. ``make test`` runs the tests
that measure them, on fixed seeds against a memory model with a 60-cycle read
latency that accepts one address and one data beat per cycle on each channel.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Target
     - Figure
     - How ``make test`` measures it
   * - Ingress rate
     - 1 request per cycle
     - A burst of requests to different lines from all five sources is taken at one request per cycle while the request limit leaves room.
   * - R channel busy
     - at least 90%
     - Random read misses from all ports keep reads queued. The fraction of cycles with an R transfer is counted from the first R beat to the last.
   * - Miss to AR
     - within 8 cycles
     - An unconflicted read miss to an idle home. Cycles from the cycle the request is taken at the port to the cycle AR is valid.
   * - Drain
     - 2,048 owned lines within 6,000 cycles
     - A region owns 2,048 lines, dirty in one run and clean in another, and answers each recall within 16 cycles while the other regions are idle. Cycles from the ``CMD`` quiesce write to the quiesce-done status bit.
   * - Drain under load
     - 2,048 owned dirty lines within 6,000 cycles, and other regions at least 60% of unloaded throughput, in the same run
     - The drain of the previous row while each other region runs the region mix of the random traffic on its own lines at the full rate its credits allow. Completed requests per 1,000 cycles are counted without a drain and during the drain, and their ratio is reported per region. The workload is defined in the test plan.
   * - Fence after a timeout
     - within ``TIMEOUT`` + 1,000 cycles
     - A region stops answering mid-recall while other requesters wait on it. Cycles from the start of the wait to the fence as defined under Region timeout and failure.
   * - Victim-caused wait
     - at most 6,003 cycles (3 slot hold times of at most 2,001 cycles)
     - A working set three times the filter size. Measured as described under Victim bound.

Each figure that a test reports is recorded in the test's log with the name of
the test.

Write bandwidth of a loaded drain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A drain of 2,048 dirty lines writes 4,096 beats to memory, and each of them also
enters the home once on the region's data channel. The other regions' own writes
need W beats and inbound data beats too. Let the others write ``w`` W beats per
cycle when no drain runs, and send ``k`` inbound data beats for each W beat (``k``
exceeds 1 where a line's recall data and write data both enter, as for a
write-partial to a line the writer holds dirty, and never exceeds 2). If they keep
60% of their throughput, a drain within 6,000 cycles needs ``0.683 + 0.6 w`` W beats
per cycle and ``0.683 + 0.6 k w`` inbound beats per cycle. The memory port carries
one beat per cycle, the home takes two inbound beats per cycle (one of each beat
number) and a region's data channel carries one. The drain therefore cannot end
before the largest of three bounds, whatever the order of the writes:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Limit
     - Bound (cycles)
     - Both targets can hold while
   * - W, one beat a cycle
     - ``4096 / (1 - 0.6 w)``
     - ``w`` is at most 0.528
   * - inbound data, two beats a cycle
     - ``4096 / (2 - 0.6 k w)``
     - ``k w`` is at most 2.195
   * - the draining region's data channel, one beat a cycle
     - 4,096
     - always

With ``k`` at most 2 and ``w`` at most 1, the inbound bound never exceeds the W
bound, so W is the binding limit. ``make test`` reports ``w`` and the W bound from
``drain_loaded`` and ``drain_loaded_stress``.

At the workload that the test plan fixes for ``drain_loaded``, ``w`` is 0.712
beats a cycle (``make sim TEST=drain_loaded SEED=1``, counted over the unloaded
phase). A drain of 6,000 cycles takes 4,096 / 6,000 = 0.683 of the W beats and
leaves 0.317 beats a cycle for the others, while at 60% of their throughput they
write 0.6 x 0.712 = 0.427 W beats a cycle. The W bound is 4,096 / (1 - 0.427) =
7,153 cycles, so both targets cannot hold together at this workload. Priority on
W for the drain's writebacks does not change this. It can only move the others'
writes past the end of the drain, and at most 128 beats can wait there (the 16
lines of the writeback buffer and the 48 tracker entries that requests may hold),
against the 6,000 x (0.683 + 0.427 - 1) = 660 W beats by which the demands exceed
one beat a cycle. The design therefore gives W no priority for the drain, and the
6,000-cycle target is missed under load with the W bound as its reason.

The home's own aim is to keep W busy through the drain and to leave the running
regions their share of it. ``drain_loaded`` reports the fraction of the drain's
cycles in which W carries a beat, and the design aims at 95%. While the drain's
writebacks and the others' writebacks both wait for the memory port, they take
turns, so the drain ends above the W bound and the running regions keep more than
60% of their throughput.

A drain of clean lines needs neither bandwidth. Under load it is limited by the
snoop filter's one lookup a cycle instead, which it shares with the running
regions as described under Quiesce.

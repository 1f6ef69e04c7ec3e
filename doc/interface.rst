Maribo-NVMe interface specification
===================================

Maribo-NVMe is the command and data path front end of an NVMe controller. It takes BAR0 register
and doorbell writes from the PCIe endpoint, fetches commands from host submission queues, hands I/O
commands to the flash back end and admin commands to firmware under an internal tag, moves their
data between host memory and two tagged streams, and writes completions and MSI-X messages to host
memory. This document describes everything that can be seen at its ports and registers. You can
write a reference model and tests from it alone.

The package ``mbo_pkg`` (``rtl/common/mbo_pkg.sv``) defines every width, enumeration and port
payload named here. Field layouts below are given most significant field first, as in the packed
structs.

Builds
------

One RTL serves two builds with the same port list.

.. list-table::
   :header-rows: 1

   * - build
     - top module
     - functions
     - I/O queue pairs per function
     - queues in all
     - MSI-X vectors per function
   * - PF
     - ``mbo_nvme_pf``
     - 1
     - 128
     - 129
     - 129
   * - SR-IOV
     - ``mbo_nvme_sriov``
     - 32
     - 8
     - 288
     - 9

Every function has its own register set, its own admin queue pair and its own I/O queue pairs with
queue IDs 1 to 128 (PF) or 1 to 8 (SR-IOV). Per-function port vectors are 32 bits wide in both
builds, and the PF build uses index 0 only. In the PF build the AxUSER function number on BAR0 and
the ``fn`` field of firmware control requests are ignored, and every access and request goes to
function 0.

Inside the block a queue is named by its global index ``gq = function × (1 + I/O queues per
function) + queue ID``, and a vector by ``function × (1 + I/O queues per function) + vector``.
These indices appear in no register but in the host port's ``AxUSER`` only as the function number.

Clock and reset
---------------

There is one clock, ``clk``, at 575 MHz (1.739 ns). ``rst_n`` is active low and asynchronous. It is
released inside the block through a two-stage synchronizer, so the first cycle in which any port
can act is the third rising edge after ``rst_n`` rises. Every valid output is low while ``rst_n`` is
low. Ready outputs can be high then (``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``d2h_tready``, ``cpl_req_ready`` and ``fwc_req_ready`` are), so every input valid must stay low
until the third rising edge after ``rst_n`` rises. Ready outputs that are held high
(``m_axi_rready``, ``m_axi_bready``) are high from the first cycle after reset.

Ports
-----

Host AXI4 manager
~~~~~~~~~~~~~~~~~

Every host memory access goes through this port: submission queue fetches, PRP list reads, data
reads and writes, completion queue entries and MSI-X messages.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - notes
   * - ``m_axi_ar*``: ``id``, ``addr``, ``len``, ``size``, ``burst``, ``user``
     - 6, 64, 8, 3, 2, 5
     - ``size`` is always 5 (32 bytes), ``burst`` always INCR, ``user`` is the function number
   * - ``m_axi_r*``: ``id``, ``data``, ``resp``, ``last``
     - 6, 256, 2, 1
     - ``rready`` is held high
   * - ``m_axi_aw*``: as AR
     - 6, 64, 8, 3, 2, 5
     -
   * - ``m_axi_w*``: ``data``, ``strb``, ``last``
     - 256, 32, 1
     - W beats follow the order of their AW requests
   * - ``m_axi_b*``: ``id``, ``resp``
     - 6, 2
     - ``bready`` is held high

``ARADDR`` is always 32-byte aligned. ``AWADDR`` is the byte address of the first byte written and
can be unaligned. Beat *i* of a write covers the 32-byte line at ``(AWADDR & ~31) + 32·i``, and
``WSTRB`` marks the bytes written. No data burst crosses a 512-byte boundary of host memory, and no
burst of any kind crosses 4 KiB. The W beats of a burst can start before its AW is on offer. W can
run up to eight bursts ahead of the AW offers, and it waits for AWREADY only when it is that far
ahead. Several accesses can be outstanding on one ID. The subordinate can return responses of
different IDs in any order and interleave read beats of different IDs beat by beat, but keeps the
order of responses within one ID. A response other than OKAY is an error.

.. list-table:: ID map
   :header-rows: 1

   * - ID
     - read client
     - write client
   * - 0 to 47
     - read mover (one ID per reassembly slot)
     - write mover
   * - 48 to 55
     - submission fetcher (I/O fetch slot modulo 8, with ID 55 also for admin SQs)
     - completion engine (CQE)
   * - 56 to 63
     - PRP walker (list reads)
     - interrupt block (MSI-X)

A function whose ``cfg_bus_master_en`` bit is clear issues no host access. An access that it would
have made is completed inside the block with SLVERR, and an ``ERR_BME_BLOCKED`` record is sent. An
address already on offer on AR or AW when the bit clears is still issued, because AXI does not let
it be withdrawn. A write whose W beats have begun is still issued too, because its beats can
already be on the W channel. At most nine writes of the function can therefore be issued after
the clear: the one on offer and up to eight whose W beats have begun. Every other access of the
function is completed inside. A write completed inside sends no W beat, and its SLVERR answer
keeps the order of its ID.

BAR0 AXI4-Lite subordinate
~~~~~~~~~~~~~~~~~~~~~~~~~~

``s_axil_*`` carries register, doorbell and MSI-X accesses. The address is 14 bits (a 16 KiB BAR
per function), the data 32 bits, and ``AxUSER`` carries the function number in the SR-IOV build.
The port accepts one write and one read a cycle, and AW and W can arrive in either order. A write
is answered after it has taken effect, except that a doorbell write is answered once it is stored
in the pending-tail table.

.. list-table:: Responses
   :header-rows: 1

   * - access
     - response
     - effect
   * - defined register, dword aligned
     - OKAY
     - as the register map says, in the bytes whose ``WSTRB`` bit is set
   * - reserved dword address inside the BAR
     - OKAY
     - reads return 0, writes are ignored
   * - address not dword aligned
     - SLVERR
     - none
   * - doorbell write with ``WSTRB`` other than ``4'hF``
     - SLVERR
     - dropped, ``ERR_BAR_ACCESS`` record

Command stream
~~~~~~~~~~~~~~

``cmd_valid``, ``cmd_ready`` and ``cmd`` (``mbo_cmd_t``) carry one beat per I/O command released to
the back end. Admin commands never appear here.

.. list-table:: ``mbo_cmd_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``sqe``
     - 512
     - the 64-byte submission queue entry as fetched (byte 0 in bits 7:0)
   * - ``tag``
     - 11
     - internal tag, 0 to 1,023
   * - ``fn``
     - 5
     - function
   * - ``qid``
     - 8
     - submission queue ID inside the function
   * - ``length``
     - 22
     - data length in bytes from the opcode table, 0 for a command without data

H2D data stream
~~~~~~~~~~~~~~~

``h2d_t*`` is an AXI4-Stream output of 256-bit beats with the host data of H2D commands (writes to
the device, and admin commands that carry data to firmware). ``tid`` is the tag. Each command's data
is sent contiguously and in byte order. A command's host reads and its H2D data can start once it
is offered on the command stream or the mailbox, before its handshake, and H2D data follows the
order in which commands were offered. The back end must accept beats of a command that it has not
yet taken.
``tkeep`` is all ones except on the last beat of a command whose length is not a multiple of 32,
where it marks the low ``length mod 32`` bytes. ``tlast`` marks the last beat of a command.
``tuser`` set on a beat means its data is not valid because a host read or list read failed (see
Errors). After a failed data read, ``tuser`` is set and the data is zero on every beat from the one
that holds the first byte of the failed 512-byte chunk to the command's ``tlast``, including any
bytes ahead of the chunk in that first beat. The back end must accept a command's ``tlast`` beat
before it sends that command's completion, except when it completes the command early with an error
status. In that case, and when a disable closes the tag, the remaining beats of the command are cut
short. The block sends at most the beats already read, then one beat with ``tuser`` and ``tlast``
set, and the tag is not freed until that ``tlast`` beat has been accepted. The back end must accept
and discard such beats.

The host reads of an early-completed command stop when the block claims the completion, at most 6
cycles after it is accepted on ``cpl_req``. From then on no read address of the command is first
offered on AR, and a read address already offered is still issued because AXI does not let it be
withdrawn, so at most one read of up to 512 bytes is issued after the claim. A disable stops the
command's reads once the walker refuses its next chunk. After a disable closes the tag, up to four
reads of the command that already wait in the host port or at the head of the read mover's AR
queue can still be issued.

D2H data stream
~~~~~~~~~~~~~~~

``d2h_t*`` is an AXI4-Stream input of 256-bit beats with the data of D2H commands (reads from the
device, and admin commands such as Identify that return data). ``tid`` is the tag and ``tlast`` ends
a packet. The sender must follow these rules:

* A command's data is sent in byte order from byte 0. Stream byte ``32·i + k`` of a tag is lane *k*
  of the *i*-th beat sent for that tag.
* Every packet except the last one of a command carries a multiple of 32 bytes.
* Packets of different tags interleave only at ``tlast``.
* The completion of a tag is sent only after the last D2H beat of that tag has been accepted.
* Data is sent only for tags of D2H commands. Data for the tag of an H2D command takes bytes of
  that command's transfer, so they can be written to its host pages and are missing from its H2D
  data.

There is no ``tkeep``. Lanes past the command's length in its last beat are ignored, and bytes sent
past the length are accepted, dropped and reported with ``ERR_D2H_EXCESS``.

Admin mailbox
~~~~~~~~~~~~~

``mbx_valid``, ``mbx_ready`` and ``mbx`` (``mbo_mbx_t``) carry every admin command to firmware.
An admin command that failed a check has no data path.

.. list-table:: ``mbo_mbx_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``sqe``
     - 512
     - the 64-byte submission queue entry as fetched
   * - ``tag``
     - 11
     - admin tag, 1,024 to 1,087 (PF) or 1,024 to 1,279 (SR-IOV)
   * - ``fn``
     - 5
     - function
   * - ``length``
     - 22
     - data length in bytes from the opcode table
   * - ``check``
     - 8
     - ``ERR_NONE`` when the entry passed the parser's checks, else the code of the first failed
       check

Completion port
~~~~~~~~~~~~~~~

``cpl_req_valid``, ``cpl_req_ready`` and ``cpl_req`` (``mbo_cpl_req_t``) carry one completion per
command, from the back end for I/O commands and from firmware for admin commands and for I/O
commands that were reported on the error stream.

.. list-table:: ``mbo_cpl_req_t``
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``tag``
     - 11
     - tag of the command
   * - ``status``
     - 15
     - NVMe status field without the phase bit (DNR in bit 14, M in 13, CRD in 12:11, SCT in 10:8,
       SC in 7:0)
   * - ``dw0``, ``dw1``
     - 32 each
     - CQE dwords 0 and 1

Firmware control port
~~~~~~~~~~~~~~~~~~~~~

``fwc_req_valid``, ``fwc_req_ready`` and ``fwc_req`` (``mbo_fwc_req_t``) carry requests, and
``fwc_rsp_valid``, ``fwc_rsp_ready`` and ``fwc_rsp`` (``mbo_fwc_rsp_t``) their responses, one per
request and in request order.

.. list-table:: ``mbo_fwc_req_t`` and ``mbo_fwc_rsp_t``
   :header-rows: 1

   * - payload
     - fields and widths
   * - request
     - ``op`` 4, ``fn`` 5, ``qid`` 8, ``addr`` 64, ``size`` 16, ``aux`` 16, ``flags`` 8, ``data`` 32
   * - response
     - ``status`` 4 (``mbo_fwc_status_e``), ``data`` 32

.. list-table:: Operations
   :header-rows: 1

   * - op
     - fields used
     - action
   * - ``FWC_NOP`` (0)
     -
     - does nothing and answers ``FWS_OK``
   * - ``FWC_CREATE_CQ`` (1)
     - ``fn``, ``qid``, ``addr`` base, ``size`` entries minus one, ``aux`` vector, ``flags`` PC (bit 0)
       and IEN (bit 1)
     - creates an I/O CQ
   * - ``FWC_CREATE_SQ`` (2)
     - ``fn``, ``qid``, ``addr`` base, ``size`` entries minus one, ``aux`` CQ ID, ``flags`` PC (bit 0)
       and priority class (bits 3:2)
     - creates an I/O SQ bound to the CQ
   * - ``FWC_DELETE_SQ`` (3)
     - ``fn``, ``qid``
     - deletes an I/O SQ, responding once every entry already claimed has been retired
   * - ``FWC_DELETE_CQ`` (4)
     - ``fn``, ``qid``
     - deletes an I/O CQ
   * - ``FWC_SET_OPCODE`` (5)
     - ``aux`` bit 8 selects the admin table, ``aux`` 7:0 the opcode, ``data`` the entry
     - writes an opcode table entry
   * - ``FWC_SET_NAMESPACE`` (6)
     - ``fn``, ``aux`` 3:0 NSID minus one, ``data`` the entry
     - writes a namespace table entry
   * - ``FWC_SET_ARB`` (7)
     - ``fn``, ``data`` HPW 31:24, MPW 23:16, LPW 15:8, AB 2:0
     - arbitration settings of the function, as in Set Features Arbitration (reset: AB 3, weights 0)
   * - ``FWC_SET_FN_ARB`` (8)
     - ``fn``, ``data`` outstanding limit 26:16, weight 7:0
     - function arbitration in the SR-IOV build (reset: limit 1,024, weight 0), ignored in the PF
       build
   * - ``FWC_SET_COALESCE`` (9)
     - ``fn``. With ``aux`` bit 15 clear, ``data`` holds TIME 15:8 and THR 7:0 of the function.
       With ``aux`` bit 15 set, ``aux`` 8:0 selects the vector and ``data`` bit 16 holds its CD
     - interrupt coalescing, as in Set Features Interrupt Coalescing and Interrupt Vector
       Configuration (reset: THR 0, TIME 0, CD 0)
   * - ``FWC_SET_TICK`` (10)
     - ``data`` 23:0 cycles per aggregation time unit
     - coalescing time base (reset: 57,500, which is 100 µs at 575 MHz). A value below twice the
       build's vector count (258 in the PF build, 576 in the SR-IOV build) is raised to that count
   * - ``FWC_READ_STATUS`` (11)
     - ``aux`` 3:0 selects, ``fn``
     - ``data`` returns the error overflow count (0), free I/O tags (1), free admin tags of ``fn``
       (2), or the function state (3: ready 0, disabling 1, quiesce 2, resetting 3, epoch 7:4,
       CSTS.RDY 8, CSTS.CFS 9, CSTS.SHST 11:10, enabled 12). Bit 12 is set when the controller
       takes CC.EN = 1 and clears when a disable or reset starts. Bits 31:13 read as zero
   * - ``FWC_SHUTDOWN_ACK`` (12)
     - ``fn``
     - firmware has finished its own shutdown work for the function (see Shutdown). It answers
       ``FWS_NOT_READY`` when no shutdown of the function is in progress

A create checks, in this order, the queue ID (1 to the number of I/O queues, else
``FWS_BAD_QID``), the function is ready (``FWS_NOT_READY``), the size (1 to 65,535, else
``FWS_BAD_SIZE``), the vector of a CQ (below the function's vector count, else
``FWS_BAD_VECTOR``) or the CQ ID of an SQ (1 to the number of I/O queues, else ``FWS_CQ_ABSENT``),
PC set and the base 4 KiB aligned (``FWS_BAD_PARAM``), the queue not already there
(``FWS_QUEUE_EXISTS``) and, for an SQ, its CQ present (``FWS_CQ_ABSENT``). A delete of queue ID 0 or
above the last I/O queue answers ``FWS_BAD_QID``, and a delete of an absent queue
``FWS_QUEUE_ABSENT``. ``FWC_READ_STATUS`` with a select above 3 answers ``FWS_BAD_PARAM``, and
``FWC_SET_COALESCE`` of a vector at or above the function's vector count ``FWS_BAD_VECTOR``. An
unknown op answers ``FWS_BAD_OP``. Firmware is expected to keep NVMe's rules that the block does
not check: an SQ is deleted before its CQ, and every command of a deleted SQ is completed before the
Delete I/O SQ command.

.. list-table:: Opcode table entry (``mbo_opcode_ent_t``, 27 bits)
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 26:5
     - ``fixed_dwords``
     - length in dwords for the FIXED rule
   * - 4:3
     - ``len_rule``
     - NONE 0, BLOCKS 1, FIXED 2, DWORDS 3
   * - 2:1
     - ``dir``
     - NONE 0, H2D 1, D2H 2 (3 is treated as unsupported)
   * - 0
     - ``supported``
     -

The length of a command is 0 for NONE, ``(CDW12[15:0] + 1) << (9 + lbads)`` for BLOCKS,
``4 · fixed_dwords`` for FIXED, and ``4 · (CDW10 + 1)`` for DWORDS. A command whose direction is
NONE has length 0 whatever its rule, so the length check and the PRP checks do not apply to it. The
namespace check of the BLOCKS rule still applies. Every opcode table entry resets to unsupported,
so firmware loads the tables before the host enables the controller.

The namespace table holds 16 entries per function (NSID 1 to 16), each ``lbads`` in bits 2:1 (LBA
size ``512 << lbads``) and ``valid`` in bit 0. Every entry resets to invalid.

Error and event stream
~~~~~~~~~~~~~~~~~~~~~~

``err_valid``, ``err_ready`` and ``err_record`` (``mbo_err_rec_t``, 65 bits) report every error the
front end detects and every controller event.

.. list-table:: Record
   :header-rows: 1

   * - bits
     - field
   * - 64:57
     - ``code``
   * - 56:52
     - ``fn``
   * - 51:44
     - ``qid``
   * - 43:33
     - ``tag``
   * - 32:1
     - ``info``
   * - 0
     - ``tag_valid``

A record with ``tag_valid`` set is never dropped, and its source waits for room. The one exception
is a disable, which drops the list record of a released command of the disabling function, because
that tag ends without a CQE. A record without a
tag is dropped when the stream cannot take it, and the drop is counted in a sticky 16-bit
saturating count read with ``FWC_READ_STATUS``. Every record without a tag that the block does not
deliver, wherever inside the block it is lost, is counted there.

.. list-table:: Controller events (no tag)
   :header-rows: 1

   * - code
     - sent when
   * - ``EVT_ENABLED`` (0x60)
     - CC.EN set and CSTS.RDY set
   * - ``EVT_ENABLE_FAILED`` (0x61)
     - CC.EN set and a check failed, CSTS.CFS set
   * - ``EVT_DISABLED`` (0x62)
     - a disable has finished and CSTS.RDY cleared
   * - ``EVT_SHUTDOWN_DONE`` (0x63)
     - CSTS.SHST became 2
   * - ``EVT_SHUTDOWN_REQ`` (0x64)
     - CC.SHN written non-zero, with SHN in ``info`` 1:0, and answered by ``FWC_SHUTDOWN_ACK``
   * - ``EVT_FLR_DONE`` (0x65)
     - a function-level reset has finished

Events are never dropped while firmware drains the stream, because the controller holds an event
until the stream takes it.

PCIe function configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cfg_bus_master_en``, ``cfg_msix_en`` and ``cfg_msix_fn_mask`` are level inputs, one bit per
function, taken from the endpoint's configuration space. The block registers
``cfg_bus_master_en``, so a change takes effect one cycle later.

``cfg_flr_req`` and ``cfg_flr_done`` carry function-level reset, one bit per function. The endpoint
pulses ``cfg_flr_req[f]`` for one cycle to start a reset of function *f*, and the block pulses
``cfg_flr_done[f]`` for one cycle when it has finished (see Function-level reset). A request for a
function that is already resetting is ignored.

Registers
---------

Each function has the register set below at the start of its BAR0. Fields not listed are reserved,
read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - offset
     - register
     - access
     - reset
     - fields
   * - 0x00
     - CAP low
     - RO
     - 0x1E03_FFFF
     - MQES 15:0 = 0xFFFF, CQR 16 = 1, AMS 18:17 = 01 (weighted round robin with urgent), TO 31:24 = 30
   * - 0x04
     - CAP high
     - RO
     - 0x0040_0020
     - DSTRD 3:0 = 0, NSSRS 4 = 0, CSS 12:5 = 0x01, MPSMIN 19:16 = 0, MPSMAX 23:20 = 4
   * - 0x08
     - VS
     - RO
     - 0x0001_0400
     - version 1.4
   * - 0x0C
     - INTMS
     - RW1S
     - 0
     - mask bits of vectors 0 to 31, read returns the mask. Bits of vectors that the function
       lacks read 0 and ignore writes
   * - 0x10
     - INTMC
     - RW1C
     - 0
     - clears mask bits, read returns the mask. Bits of vectors that the function lacks read 0
       and ignore writes
   * - 0x14
     - CC
     - RW
     - 0
     - EN 0, CSS 6:4, MPS 10:7, AMS 13:11, SHN 15:14, IOSQES 19:16, IOCQES 23:20
   * - 0x1C
     - CSTS
     - RO
     - 0
     - RDY 0, CFS 1, SHST 3:2
   * - 0x20
     - NSSR
     - RO
     - 0
     - not supported (NSSRS = 0)
   * - 0x24
     - AQA
     - RW
     - 0
     - ASQS 11:0, ACQS 27:16 (entries minus one)
   * - 0x28, 0x2C
     - ASQ
     - RW
     - 0
     - admin SQ base, bits 11:0 read 0
   * - 0x30, 0x34
     - ACQ
     - RW
     - 0
     - admin CQ base, bits 11:0 read 0
   * - 0x1000 + 8·y
     - SQ *y* tail doorbell
     - WO
     - 0
     - new tail 15:0, bits 31:16 must be 0
   * - 0x1004 + 8·y
     - CQ *y* head doorbell
     - WO
     - 0
     - new head 15:0, bits 31:16 must be 0
   * - 0x2000 + 16·v
     - MSI-X table entry *v*
     - RW
     - mask 1
     - +0 address low, +4 address high, +8 data, +C vector control (bit 0 mask)
   * - 0x3000 + 4·k
     - PBA dword *k*
     - RO
     - 0
     - pending bit of vector ``32·k + j`` in bit *j*

While CC.EN or CSTS.RDY is set, a CC write can change only EN and SHN. The halves of CAP, ASQ and
ACQ can be accessed in either order. INTMS and INTMC mask vectors 0 to 31 of the function in
addition to the MSI-X masks.

Controller operation
--------------------

Enable
~~~~~~

Setting CC.EN checks CC and AQA. MPS must be at most 4, AMS must be 0 (round robin) or 1 (weighted
round robin with urgent), CSS must be 0, and ASQS and ACQS must be at least 1. On a failed check
CSTS.CFS is set, CSTS.RDY stays clear and an ``EVT_ENABLE_FAILED`` record is sent. Otherwise the
block creates the admin CQ (base ACQ, ACQS + 1 entries, vector 0, interrupts enabled) and the admin
SQ (base ASQ, ASQS + 1 entries), sets CSTS.RDY and sends ``EVT_ENABLED``.

Disable
~~~~~~~

CC.EN can be cleared at any time, with commands at any stage. When the controller has no earlier
work, the disable has begun by the cycle in which the CC write that clears EN is answered. Work
that the controller took up before the write delays it by as long as that work takes: the CC events
of earlier writes (of any function in the SR-IOV build), an enable or the end of a disable that it
is running, a firmware queue operation that holds the queue context, and an event record that waits
until firmware takes earlier records. The block does the following for the function, in this
order:

1. It marks the function disabling and advances its epoch. From then on no claim is granted, every
   entry fetched or being fetched for the function is discarded without a tag, and no new CQE or
   MSI-X write is started.
2. Every tag of the function that was never released is closed and returned to the pool by the
   block, once any list read for it has returned or been dropped. Every released tag is closed for
   data. Later D2H data for it is dropped, its H2D data is cut short, and its completion frees it
   without a CQE (``ERR_CPL_STALE``).
3. It waits until every host access of the function has returned.
4. It discards parked and queued completions and pending interrupts of the function, deletes all
   its queues, clears CSTS.RDY, CFS and SHST, and sends ``EVT_DISABLED``.

A command that is already offered on the command stream or the mailbox when the disable begins is
still handed over and counts as released from that cycle, so the disable never waits for the back
end or firmware to take it. No other command of the function is offered after the disable begins, and a list command whose
release waits in the block at that time is closed as in step 2.
A command of the function that waits in the block behind commands of other functions, which the
back end or firmware is holding back, is closed as in step 2 without waiting for them. It sends
no record and reaches no port. Entries of the function that are still fetched, or being fetched,
behind entries of other functions do not hold up the deletion of its queues either. Their claims
are retired as soon as their reads have returned, and the entries are discarded when they reach
the parser. Commands of other functions keep their order. An entry that was
discarded without a tag still sends its ``ERR_ENTRY_DISCARDED`` record. That record and the
``ERR_FETCH_READ`` and ``ERR_BME_BLOCKED`` records of entries fetched before the disable can arrive
after ``EVT_DISABLED``, even after the function has been enabled again. They then describe the
queues from before the disable, and an SQ ID in them may by then name a new SQ. Released tags
return to the pool only when firmware or the back end completes them, which may be after CSTS.RDY
has cleared and after a new enable. Such a completion is recognized by a stale mark
that the disable sets on the tag, so the epoch's wrap never makes an old tag look current. No host
byte, CQE or MSI-X message of the function is written after CSTS.RDY clears, until the host sets
CC.EN again. Setting CC.EN while the disable is still in progress takes effect once it has
finished. Every command the host issued before the disable is either completed before CSTS.RDY
clears or lost with its queue.

Shutdown
~~~~~~~~

Writing a non-zero CC.SHN while CSTS.RDY is set stops grants for the function, sets CSTS.SHST to 1
(processing) and sends an ``EVT_SHUTDOWN_REQ`` record with SHN in ``info`` 1:0 to firmware.
Firmware then completes or aborts the commands it holds, saves its volatile state, and answers with
``FWC_SHUTDOWN_ACK``. Commands such as Asynchronous Event Requests that firmware keeps do not hold
up the shutdown. After the acknowledgement, once no completion, CQE write or MSI-X write of the
function is in progress, SHST becomes 2 (complete) and an ``EVT_SHUTDOWN_DONE`` record is sent. An
abrupt shutdown (SHN = 2) follows the same steps, and firmware is expected to acknowledge it
without saving. Completions that firmware sends after the acknowledgement are still posted.
A change of SHN while a shutdown is in progress or complete sends no further
``EVT_SHUTDOWN_REQ``. Clearing CC.EN during or after a shutdown disables the function as above.

NVM Subsystem Reset
~~~~~~~~~~~~~~~~~~~

CAP.NSSRS is 0. The NSSR register reads 0 and ignores writes, including the value 0x4E564D65, so the
host resets a controller with CC.EN or, through the endpoint, with a function-level reset.

Function-level reset
~~~~~~~~~~~~~~~~~~~~

A pulse on ``cfg_flr_req[f]`` disables function *f* as a CC.EN clear does, marking it resetting
while it runs. The disable begins at most 3 cycles after the pulse. When the controller has by
then taken up work for function *f* (a CC event, an enable, an event record or the end of a
disable), the disable begins at most 2 cycles after that work has finished instead. The reset
also returns the function's registers (CC, AQA, ASQ, ACQ, INTMS), its MSI-X table entries
(masked), its PBA bits, its coalescing and arbitration settings to their reset values. When all of
this is done, ``cfg_flr_done[f]`` pulses and an ``EVT_FLR_DONE`` record is sent in place of
``EVT_DISABLED``. The other functions keep running. BAR0 accesses to a resetting function complete normally, writes are
ignored and reads return reset values. The opcode and namespace tables are not affected.

Queue deletion with commands outstanding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``FWC_DELETE_SQ`` answers once every entry already claimed has been retired and has passed the
parser's checks. During a disable of its function the delete does not wait for those entries,
because they are discarded. No entry of the SQ is claimed once its delete has begun, so entries not yet claimed stay in the ring. Entries of the SQ
that reach the parser after the delete has begun are reported with ``ERR_CMD_SQ_DELETING`` and
their tag, so firmware completes them as aborted. Commands of the SQ already released keep running,
and their completions post to the CQ that the SQ was bound to when the command was parsed, also
after the SQ has been deleted. ``FWC_DELETE_CQ`` discards every parked completion of the CQ. Each of
them, and every later completion bound to the CQ, frees its tag without a CQE and is reported with
``ERR_CPL_CQ_ABSENT``. This holds also when a CQ with the same ID has been created since, as long as
that ID has been created fewer than 16 times since the command was parsed. A completion belongs to
the CQ it was bound to, not to its ID. Firmware must not hold a completion across 16 creates of its
CQ's ID.

Submission queues
-----------------

Doorbells
~~~~~~~~~

A doorbell write is checked as soon as it arrives. It is dropped and reported when the queue ID is
above the function's last I/O queue (``ERR_DB_RANGE``), when the queue does not exist
(``ERR_DB_DELETED``), or when the value is not below the queue size or has bits 31:16 set
(``ERR_DB_VALUE``). The record carries ``fn``, ``qid`` and ``info`` = bits 30:0 of the written
value, with ``info[31]`` set for a CQ head doorbell. For ``ERR_DB_RANGE``, ``qid`` holds the low 8
bits of the doorbell's queue index.

A valid write is kept in a pending-tail table with one entry per SQ tail and per CQ head. The entry
holds the newest value, so several doorbells to one queue before the entry drains are merged into
one update with the last value. Entries drain round robin, at most one a cycle, into the queue
context store, which applies the checks that need live state:

* The queue must still exist (``ERR_DB_DELETED``).
* An SQ tail is accepted only when ``(new − tail) mod size ≤ size − 1 − (tail − head) mod size``,
  where ``head`` is the consumed head. Otherwise ``ERR_DB_SQ_OVERRUN``.
* A CQ head is accepted only when ``(new − head) mod size ≤ (tail − head) mod size``. Otherwise
  ``ERR_DB_CQ_OVERRUN``.

A rejected update changes nothing. Deleting a queue discards its pending entry.

Fetch and the consumed head
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A grant claims up to eight entries of one SQ from its fetch pointer. The claim never passes the
tail, the end of the ring or a 4 KiB boundary of host memory, so one claim is one read of 64 bytes
per entry. Up to 36 claims are in flight, at most 32 of them for I/O SQs and 4 for admin SQs, so
commands of one class that are held never take a fetch slot of the other. At most 32 fetch reads
are outstanding at the host port, because each of the 8 fetch IDs carries at most 4. The fetch
reads of admin SQs use ID 55 together with four I/O fetch slots. When ID 55 has room, an admin
fetch read is issued ahead of the I/O fetch reads that wait for that ID, and an I/O fetch read
waiting for ID 55 is passed by at most 4 admin fetch reads. Entries reach
the parser in ring order, and the SQ's consumed head advances when a claim's read has returned. The SQ head
reported in a CQE is the consumed head read while the completion is processed. It always lies past
the command's own entry and never past the tail the host has written, but its exact value depends
on fetch timing. For an
SQ deleted while its command ran, it is the consumed head at which the delete finished, or the
consumed head of a new SQ created with the same ID since. A read error on a fetch discards every entry of
that read, marks the SQ failed, and sends ``ERR_FETCH_READ``. A failed SQ is not fetched again until
it is deleted and created anew.

Arbitration
~~~~~~~~~~~

Inside a function the admin SQ wins first. With CC.AMS = 0 every ready I/O SQ of the function shares
one round robin. A claim takes at most ``2^AB`` entries, and never more than 8. A queue is not
granted again until its previous claim has been applied, which is done at the latest when the
claim's fetch read has returned. A grant needs a free fetch slot of its class, a free tag in the
queue's pool that no other claim has already counted on, and the function ready and not shutting
down. A claim
is capped at the number of such tags, so all 1,024 I/O tags can be in use at once.

A claim takes every entry that its limits allow. These are the tail held in the SQ context at the
grant, the end of the ring, a 4 KiB boundary, ``2^AB`` and 8, the tags it can count on and, with
CC.AMS = 1, the credit left to its class in the round. A claim shorter than ``2^AB`` is therefore
always cut by one of the other limits.

With CC.AMS = 1 (weighted round robin with urgent priority class) the order inside a function is:
the admin SQ, then urgent SQs in round robin, then the high, medium and low classes. The three
weighted classes share grants by weights HPW + 1, MPW + 1 and LPW + 1 counted in entries. Each
class starts a round with credit equal to its weight, a claim never takes more entries than its
class has credit left, and a round ends when no class that has a ready SQ has credit, when every
class's credit is then reloaded. Inside a class the SQs are served in round robin. Over any
stretch in which all three classes stay ready, the share of entries of each class is within 5% of
``weight / (HPW + MPW + LPW + 3)``. New HPW, MPW, LPW and AB values from ``FWC_SET_ARB`` are taken
at the start of the function's next round, never in the middle of one.

An urgent SQ that has entries to fetch is passed over only while a fetch read of its own is
outstanding, so a weighted SQ can be granted during an urgent backlog only when every urgent SQ
with entries left has a read in flight.

Under round robin, a ready I/O SQ is granted before any other I/O SQ of its function is granted
twice. Under weighted round robin that bound holds within each class. Across the classes, every
weighted class with a ready SQ is granted in each round for as long as no admin or urgent SQ of the
function is ready, because strict priority admits no bound across it.

In the SR-IOV build a weighted round robin across functions sits above the per-function order, so
admin SQs are served inside the function rounds. Function *f* gets ``weight + 1`` grants a round,
admin and I/O grants alike, and each grant goes to the function's admin SQ if it can be granted and
otherwise to one of its I/O SQs. A function that is not ready, or that has no SQ that can be
granted, is skipped without costing a grant slot. A function whose outstanding I/O commands (tags
allocated since the function was last enabled and not yet freed, plus entries claimed and not yet
parsed) reach its limit gets no I/O grant until one of them ends. Admin commands are not counted
against the limit and are still granted at it.

The admin SQs of all functions share the 4 admin fetch slots. An admin SQ with a free admin tag
that finds no admin slot free, or finds other admin SQs already waiting for one, joins the admin
wait list. SQs join one a cycle, in round-robin order of their functions when several are waiting
to join, and leave the list in the order they joined. Only the SQ at the head of the list is
offered. It is granted at the first free admin slot ahead of the function round robin while its
function has credit left in the round, and otherwise as the first grant of the next round. No other
admin SQ is granted while the list holds one. A function whose admin SQ is on the list still offers
its I/O SQs, so an admin class that is held downstream stops admin grants only. An SQ that stops
waiting (its function stops, for example) leaves the list when it reaches the head.

An admin SQ of function *f* waits from the first cycle in which it is ready, has no claim in flight,
has a free admin tag that no claim counts on and its function is ready and not shutting down, to
its grant, on the wait list or not. While it waits, the other functions receive at most
``S − (weight_f + 1) + 31`` grants, where *S* is the sum of ``weight + 1`` over all functions. The
bound also holds while every admin slot is taken, and the count does not start again when the
slots fill. To keep it, once the other functions have received ``S − (weight_f + 1) − 2`` grants
during the wait, they receive at most one more grant before their I/O SQs are held until the
waiting SQ is granted. Held I/O SQs are not offered and do not keep a function round open. Every
admin SQ that waits meanwhile joins the list, and the SQs listed ahead, at most 31, are still
granted as admin slots free.

The bound does not hold for a wait in which the admin class is held downstream. The admin class
counts as held in a cycle in which every admin slot is taken and, in each of the 64 cycles before
it, the fetcher held a fetched admin entry for which the parser had no room. The I/O hold then
ends, so the other functions' I/O keeps going while firmware does not take mailbox commands.

Commands
--------

Tags
~~~~

Tags 0 to 1,023 are I/O tags, shared by every function. The admin tags follow them. In the PF build
tags 1,024 to 1,087 all belong to function 0. In the SR-IOV build function *f* owns the eight tags
``1024 + 8f`` to ``1031 + 8f`` (1,024 to 1,279 in all), so a function can hold four Asynchronous
Event Requests and still fetch, for example, Create I/O CQ and Abort. Firmware should advertise an
Asynchronous Event Request Limit of at most 4 (AERL = 3) in the SR-IOV build.

A tag is owned by the front end from parse to release, then by the back end or firmware until its
completion request, then by the completion engine until its CQE write is acknowledged. A tag is
never allocated while it is owned. A command is released when it is handed to the command stream,
to the mailbox, or to firmware in an error record that carries its tag. In the last case firmware
owns the tag and must complete it, and the command never reaches the back end.

Parser checks
~~~~~~~~~~~~~

Every fetched entry passes these steps in order. The first failing check decides.

.. list-table::
   :header-rows: 1

   * - condition
     - action for an I/O entry
     - code
   * - SQ deleted, or function not ready or disabling
     - discarded without a tag
     - ``ERR_ENTRY_DISCARDED`` (no tag)
   * - SQ being deleted
     - tag allocated, reported, not sent
     - ``ERR_CMD_SQ_DELETING``
   * - opcode not supported, or direction 3
     - tag allocated, reported, not sent
     - ``ERR_CMD_OPCODE``
   * - FUSE (CDW0 9:8) or PSDT (CDW0 15:14) not zero
     - as above
     - ``ERR_CMD_FIELD``
   * - BLOCKS rule and NSID not 1 to 16 or namespace invalid
     - as above
     - ``ERR_CMD_NAMESPACE``
   * - length above 2 MiB
     - as above
     - ``ERR_CMD_LENGTH``
   * - PRP1 bits 1:0 not zero
     - as above
     - ``ERR_CMD_PRP_OFFSET``
   * - two-page transfer and PRP2 not page aligned
     - as above
     - ``ERR_CMD_PRP_OFFSET``
   * - list transfer and PRP2 bits 2:0 not zero
     - as above
     - ``ERR_CMD_PRP_OFFSET``

The PRP checks apply only to commands whose length is not zero. Entries of a claim that was made
before the function's last disable began are discarded like those of a deleted SQ, whatever
happens to the function or the SQ later, so no entry fetched before a controller reset is executed
after it. A reported I/O command carries
``tag``, ``fn``, ``qid`` and ``info`` (CID in 15:0, opcode in 23:16). An ``ERR_ENTRY_DISCARDED``
record carries ``fn``, ``qid`` and ``info`` in the same way, without a tag.
Firmware completes it through the completion port, normally with the status of the table below.
An admin entry always goes to the mailbox, with the code of its first failed check in ``check``.

.. list-table:: Suggested NVMe status for reported commands
   :header-rows: 1

   * - code
     - status
   * - ``ERR_CMD_OPCODE``
     - 0x0001 Invalid Command Opcode
   * - ``ERR_CMD_FIELD``, ``ERR_CMD_LENGTH``
     - 0x0002 Invalid Field in Command
   * - ``ERR_LIST_READ``
     - 0x0004 Data Transfer Error
   * - ``ERR_LIST_ENTRY``
     - 0x0013 PRP Offset Invalid
   * - ``ERR_CMD_NAMESPACE``
     - 0x000B Invalid Namespace or Format
   * - ``ERR_CMD_PRP_OFFSET``
     - 0x0013 PRP Offset Invalid
   * - ``ERR_CMD_SQ_DELETING``
     - 0x0008 Command Aborted due to SQ Deletion

Data transfer
-------------

The memory page size is ``4096 << CC.MPS``. A transfer touches
``n = ceil((PRP1 mod page + length) / page)`` pages. With ``n ≤ 1`` only PRP1 is used. With
``n = 2`` PRP2 is the address of the second page. With ``n > 2`` PRP2 points to a PRP list.
PRP1 can carry any dword offset. Stream byte *s* of a command is host byte ``PRP1 + s`` while
``s < page − PRP1 mod page``, and ``PRP2 + s − (page − PRP1 mod page)`` after that. No host byte
outside those pages is read or written.

Host accesses for data never cross a 512-byte boundary of host memory or a memory page. In steady
state, every data write is a full 512-byte burst whatever the PRP1 offset. For D2H data this holds
while packets interleave across at most 32 tags that have data left to send, at any write-response
latency and whenever the completion comes, because a tag's last block is written once its last
packet has arrived. A tag that the walker has closed for data (after a disable, say) still counts as one
of those 32 until its drain or until up to 4,096 cycles after the block last found it open,
whichever comes first. A packet of a further tag waits until the tags already open are known to have
data left, then makes the least recently written tag's open block go out early as a shorter burst,
and waits until that tag's chunks are queued for writing. With packets shorter than a chunk across
more than 32 tags, every write can carry as little as one packet. Each packet of a tag without a
context then waits for such an eviction, which takes about one round trip of the PRP walker, and
the 48 write IDs, each held until its write response, allow at most 48 writes per round trip of a
host write. With one-beat packets for 96 tags and host writes answered after 800 ns, the D2H input
takes about 0.1 beats a cycle and no less than 0.095, against about one beat a cycle within 32
tags. With more tags, fewer packets find their tag's block open and the rate is lower. Data reads
are issued for the 32-byte lines that cover the requested bytes.

PRP lists
~~~~~~~~~

With ``n > 2`` PRP2 is the address of the first list entry and may have any qword offset in its
page. The list holds the addresses of pages 2 to *n* in order. Each list page holds
``page / 8`` entries. When more entries remain than fit in the rest of a list page, its last entry
is a chain pointer to the next list page instead of a data page. When the transfer ends exactly at
the last entry of a list page, that entry holds data and is not followed. Every list entry must be
page aligned (bits ``log2(page) − 1`` to 0 zero), and a chain pointer must be qword aligned with bits
2:0 zero. The NVMe base specification (PRP entry layout) allows a page offset only in PRP1 and in
the list pointer of the command (PRP2), so a host that keeps the rule writes chain pointers page
aligned. The block also accepts a chain pointer with a qword offset and reads the next list page
from that entry on.

The walker reads list entries in groups of up to 64 entries (512 bytes) that never cross a
512-byte boundary of host memory, so the first group can be shorter when PRP2 has an offset. Each
list read is 16 beats at most, issued with an ID of 56 to 63 on the host port, and the list reads
of one command can return in any order and interleaved. No list read goes past the last entry the
transfer needs, and the chain pointer of a list page is read as soon as the walker enters that
page. A list command is released to the command stream or mailbox only once its first group has
arrived. When the first group ends at the list page's chain pointer, the release also waits for the
first group of the next list page. Commands behind it can be released first.

A list read that returns SLVERR or DECERR, a list entry that is not page aligned, or a chain
pointer with bits 2:0 not zero is a list error. A failed read of a group fails from the first entry
of that group, and a failed read of the chain pointer alone fails every page after the chain slot,
because the next list page cannot be found. An error on the 512 bytes that end with the chain slot
therefore fails from the first entry of that group, whether or not the walker also read the chain
pointer alone. A chain pointer that is not qword aligned is reported as ``ERR_LIST_ENTRY``, as NVMe
reports a misaligned PRP list entry with PRP Offset Invalid. The walker does not follow it, so
every page after the chain slot fails. When a command has more than one list error, the earliest
failed entry decides which pages move no data.

An error in the first group stops the release. An I/O command is then handed to firmware in an
``ERR_LIST_READ`` or ``ERR_LIST_ENTRY`` record with its tag, and an admin command goes to the
mailbox with that code in ``check``. An error in any later group, even one found before the
release, is reported after the release. The walker marks the tag's data error and sends the record
with the tag (``qid`` and ``info`` are 0 in it) only after the command's handshake on the command
stream or the mailbox, so the command reaches the back end or firmware ahead of its record. Only
the first list error of a command is reported. No data moves for a page at or after the failed
entry. The rest of an H2D command's data leaves with ``tuser`` set and the command ends with its
``tlast``. D2H data for pages at or after the failed entry is accepted and dropped. The CQE status
becomes the one the completions section names.

Completions and interrupts
--------------------------

A completion request drains its tag first. Every D2H byte accepted before the completion is
written and acknowledged, and every host read of the tag has returned, before the CQE write is
issued. The CQE is one 16-byte write:

.. list-table::
   :header-rows: 1

   * - dword
     - contents
   * - 0
     - DW0 from the completion request
   * - 1
     - DW1 from the completion request
   * - 2
     - SQ ID (31:16), SQ head (15:0)
   * - 3
     - status (31:17), phase (16), CID (15:0)

A success status becomes an error status when the front end saw a data error for the command:
0x0013 PRP Offset Invalid for an invalid PRP list entry, which takes precedence, or 0x0004 Data
Transfer Error for a failed list read, data read or data write. Any other status is kept.

A completion for a tag that the back end or firmware does not own (free, already completed, or
still in the front end) is dropped and reported with ``ERR_CPL_TAG``. A completion whose command
was fetched before the function's last disable frees its tag without a CQE (``ERR_CPL_STALE``).

When the CQ is full (its tail plus one equals its head) the completion is parked. Parked
completions of one CQ are posted in their order of arrival when a CQ head doorbell makes room, and
completions to other CQs are not held up. A completion whose CQ no longer exists frees its tag and
is reported (``ERR_CPL_CQ_ABSENT``). The tag is freed when the CQE write is acknowledged.

Only an acknowledged CQE counts toward an interrupt, and only for a CQ with interrupts enabled and
MSI-X enabled on the function. Each vector keeps a count of such CQEs since its last message and
the time of the first of them. With the function's aggregation threshold THR and time TIME (from
``FWC_SET_COALESCE``), a vector becomes due when its count reaches THR + 1, or when TIME units of
the tick have passed since its first uncounted CQE, whichever comes first. The due vector sends one
message, and its count and timer restart. The time is checked once per tick, so a vector due by time
fires between TIME and TIME + 1 ticks after its first CQE. With THR and TIME both zero, with the
vector's CD bit set, and always for vector 0 (the admin CQ's vector), every CQE makes the vector
due at once. The tick is ``FWC_SET_TICK`` cycles long, never shorter than the minimum in the
firmware control table, because the timers are visited one vector a cycle.

A vector that becomes due while masked by its table entry, by ``cfg_msix_fn_mask`` or by INTMS sets
its PBA bit instead of sending, and clearing the mask later sends one message and clears the bit.
An unmasked vector also passes through its PBA bit for a few cycles on its way to the message, so
a PBA read can see it set. Whether a CQE that makes an unmasked vector due while that vector's
message waits shares that message is free, so a vector can send fewer messages than it has CQEs.
Every acknowledged CQE is still followed by a message of its vector that is issued after it.
With ``cfg_msix_en`` clear nothing is counted or sent. The message is a 4-byte write of the table
entry's data to its address, issued only after the CQE writes it covers are acknowledged. A failed
MSI-X write is reported (``ERR_MSIX_WRITE``). A disable drops the function's counts, timers and
pending bits.

Message timing
~~~~~~~~~~~~~~

The table gives the latest cycle at which a message's AWVALID rises on the host port, counted
from the event that makes its vector due, when no other traffic is in the block. The CQE
acknowledgement is the B handshake of the CQE write. The message reads its table entry, takes one
of eight message IDs (56 to 63) and passes the host port's write arbitration, and its AW is
registered once more before it reaches the port.

.. list-table::
   :header-rows: 1

   * - event
     - AWVALID of the message, at the latest
   * - CQE acknowledged, vector due at once or threshold reached
     - 16 cycles after the B handshake (13 when no timer sweep is running)
   * - timer expiry
     - (TIME + 1) × tick + 16 cycles after the B handshake of the first uncounted CQE, and never
       before TIME × tick
   * - unmask by a table entry write or an INTMC write
     - 10 cycles after the later of the write's AW and W handshakes on the BAR port
   * - unmask by ``cfg_msix_fn_mask`` or ``cfg_msix_en``
     - 6 cycles after the input changes

Under load a message can also wait for the following, and each adds to the bound:

* one cycle for every cycle in which an address is offered on the host port's AW channel before
  the message's own, whether it waits for AWREADY or wins the write arbitration ahead of the
  message (data writes, CQE writes and other messages, including other due vectors ahead of it in
  the scan, which starts one message a cycle);
* four cycles for every other CQE acknowledged meanwhile, which takes its turn in the interrupt
  block's event queue and coalescer;
* every cycle in which all eight message IDs are taken, an ID being freed by the B of its message,
  or, for a failed message, when its error record has been taken;
* for a timer expiry, up to one vector count of cycles (129 in the PF build, 288 in the SR-IOV
  build) by which events can delay the timer sweep;
* for an unmask by a register write, older BAR writes still in the doorbell pipeline (up to three
  cycles) and a register window access already in progress.

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - action
     - record
   * - doorbell out of range, to a deleted queue, or with a bad value
     - dropped
     - ``ERR_DB_*`` (no tag)
   * - SQ tail past the consumed head, CQ head past the tail
     - dropped
     - ``ERR_DB_SQ_OVERRUN``, ``ERR_DB_CQ_OVERRUN``
   * - SQ fetch read error
     - entries of that read discarded, SQ failed
     - ``ERR_FETCH_READ``
   * - I/O command fails a check
     - not sent to the back end
     - ``ERR_CMD_*`` with tag
   * - list read error, list entry not page aligned, or chain pointer not qword aligned
     - as in PRP lists, and the status becomes 0x0004 or 0x0013
     - ``ERR_LIST_READ``, ``ERR_LIST_ENTRY`` with tag
   * - data read error
     - ``tuser`` set and data zero from the beat that holds the chunk's first byte to the
       command's ``tlast``, no further reads,
       status becomes 0x0004
     - ``ERR_DATA_READ`` with tag. No record is sent for a read that fails after its command's
       completion has been claimed
   * - data write error
     - status becomes 0x0004
     - ``ERR_DATA_WRITE`` with tag
   * - D2H data for a free tag or a tag closed for data
     - accepted and dropped
     - ``ERR_D2H_CLOSED`` (no tag, ``fn`` and ``qid`` 0, ``info`` = TID), one for each chunk
       request that the walker answers as closed. The data of a closed tag makes at least one,
       and at most one per beat
   * - D2H bytes past the command's length
     - accepted and dropped
     - ``ERR_D2H_EXCESS`` with tag
   * - completion for a free, duplicate or front-end tag
     - dropped
     - ``ERR_CPL_TAG`` (no tag, ``fn`` and ``qid`` 0, ``info`` = tag)
   * - completion from before the function's last disable, or bound to a deleted CQ
     - tag freed, no CQE
     - ``ERR_CPL_STALE``, ``ERR_CPL_CQ_ABSENT`` (the tag in ``tag`` and ``info``, ``tag_valid``
       clear, because firmware has nothing left to do for it)
   * - CQE or MSI-X write error
     - tag freed as usual
     - ``ERR_CQE_WRITE`` with tag, ``ERR_MSIX_WRITE``
   * - access of a function with bus master enable clear
     - completed inside the block with SLVERR
     - ``ERR_BME_BLOCKED``

Ordering and concurrency
------------------------

Operations on one queue are applied in the order they reach its context, exactly as if they ran
one at a time. Commands can be dispatched and completed in any order. The cases below are where
requests can meet on one address or resource.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - two doorbells to one queue before it drains
     - merged, the queue sees the second value only
   * - a doorbell written in the cycle its entry drains
     - the drain carries the older value, the entry stays pending with the new one and drains later
   * - a doorbell against a queue delete
     - a doorbell checked before the delete is applied and then discarded with the queue, and one
       checked after it is dropped with ``ERR_DB_DELETED``. The order between the two is free
   * - a CQ head doorbell against a post to the same CQ
     - applied in context order. A post that finds the CQ full parks and is retried after the head
       update, so no completion is lost either way
   * - back-to-back operations on one queue context
     - each sees the result of the one before it
   * - two chunk requests for one tag
     - translated in request order, the second continues where the first ended
   * - a completion against the last D2H beat of its tag
     - the sender must let the beat be accepted first, and every byte accepted before the completion
       is written before the CQE
   * - a completion against a disable of its function
     - a completion of an older epoch frees its tag without a CQE
   * - admin and I/O commands while one output is held
     - the command stream and the mailbox are independent, so holding one does not delay the
       other, except that list commands of both share the walker's list slots. Each keeps fetch
       order apart from list commands
   * - an admin entry and an I/O entry that are ready for the same dispatch step: the error
       record, the PRP registration, the H2D release to the read mover, or the close of the tag
       after a disable
     - the two classes take turns on each step, so a waiting entry is served before the other
       class is served twice on it. A list command whose first group has arrived goes ahead of
       both. The command stream and the mailbox each carry one command every two cycles while
       their class has commands ready
   * - a register write against a doorbell in flight
     - independent. A doorbell already stored is applied even if CC changes after it, unless the
       queue is deleted first
   * - CC.EN cleared during a list read
     - the read returns into a dropped generation, the list slot frees, and no byte of it reaches
       host memory or the back end
   * - a completion to a full CQ against a head doorbell that frees it
     - the completion is posted once the head update is applied, whichever of the two reaches the
       CQ context first
   * - an early error completion against H2D data still queued for its tag
     - the data is cut short as the H2D stream section states, and the tag is freed after its
       ``tlast``
   * - ``FWC_SET_ARB`` against traffic
     - the new settings apply from the function's next round
   * - a CQE write and the MSI-X message it causes
     - the message is issued only after the CQE write is acknowledged
   * - data writes and the CQE of one command
     - the CQE write is issued only after every data write of the command is acknowledged
   * - a record with ``tag_valid`` and the CQE of its command
     - the CQE write is issued only after the record has been taken on the error port, so the
       tag in the record has not been freed and cannot name a later command. The CQE waits while
       firmware holds ``err_ready`` low. ``ERR_CQE_WRITE`` reports the CQE write itself and
       follows it. An ``ERR_D2H_EXCESS`` record for beats that arrive after the command's
       completion request can be taken after its CQE

Limits
------

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - queue size
     - 2 to 65,536 entries
   * - commands in flight
     - 1,024 I/O, and 64 admin (PF) or 8 admin per function (SR-IOV)
   * - fetches in flight
     - 36 claims of up to 8 entries, 32 for I/O SQs and 4 for admin SQs
   * - transfer length
     - 2 MiB
   * - memory page size
     - 4 KiB to 64 KiB
   * - host data reads in flight
     - 48 of up to 512 bytes
   * - host data writes in flight
     - 48
   * - namespaces
     - 16 per function

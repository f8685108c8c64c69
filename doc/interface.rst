..
   ============================================================================
   interface.rst : ports, messages, registers and rules of shn_llc
   ============================================================================

======================================
Schilthorn LLC interface specification
======================================

1 Design
========

The Schilthorn LLC is the shared last-level cache and coherence home of a
heterogeneous SoC. It is built of NUM_SLICES address-interleaved slices. Each
slice is the home of the lines that the home function (section 5) maps to it,
has its own network link and its own AXI4 master, and never talks to another
slice. One APB register block and one interrupt output serve all slices.

Every client keeps coherence at 32-bit word granularity with one request set:
ReqV, ReqS, ReqWT, ReqO, ReqWT+data, ReqO+data and ReqWB. The request set, the
LLC states I, V, S and O, allocation per line with ownership per word, and the
owner ID held in the data field of an owned word follow the reference talk
"Spandex: Flexible Heterogeneous Coherence Interface" (sections "Device Request
Interface", "Spandex LLC" and "External Request Interface"). The message
encodings are our own. Word-owning accelerator caches speak the request set
directly. A MESI L1 attaches through shn_mesi_tu and a self-invalidating GPU L1
through shn_gpu_tu, one instance per client on the client side of the network.

The block has one clock (clk) and one active-low asynchronous reset (rst_n),
which is its only reset domain.

1.1 Parameters
--------------

The parameters of shn_llc are listed below. The first column of values is the
full-size configuration (make synth). The layout configuration (make pnr) uses
NUM_SLICES = 1 and NUM_SETS = 64 with the other defaults.

.. list-table::
   :header-rows: 1
   :widths: 22 18 22 38

   * - Parameter
     - Default
     - Legal values
     - Meaning
   * - NUM_SLICES
     - 8
     - 1 to 16
     - Slices, each one home with its own link and AXI4 master
   * - NUM_SETS
     - 512
     - power of two, 16 to 65536
     - Sets per slice
   * - NUM_WAYS
     - 16
     - 4, 8 or 16
     - Ways per set
   * - LINE_BYTES
     - 64
     - 64 or 128
     - Line size
   * - NUM_CLIENTS
     - 32
     - 2 to 32
     - Clients, with IDs 0 to NUM_CLIENTS - 1
   * - NUM_TRACKERS
     - 48
     - 8 to 64
     - Transaction trackers per slice, one reserved for ReqWB
   * - PADDR_WIDTH
     - 48
     - 40 to 52
     - Physical address width
   * - SHARERS_EN
     - 1
     - 0 or 1
     - Sharer directory and ReqS support
   * - NUM_VBUFS
     - 8
     - 1 to 16
     - Victim buffers per slice
   * - S_CAPABLE_RESET
     - 32'hFFFF_FFFF
     - any
     - Reset value of the S_CAPABLE register
   * - LINE_OWNERS
     - 32'h0000_0000
     - any
     - Bit c marks client c as a line-granular owner (section 6.4). The
       integrator sets the bit of every client attached through shn_mesi_tu
       and of no other. Bits at and above NUM_CLIENTS are ignored.
   * - REQ_GEN_DEPTH
     - 8
     - 1 to 16
     - Slice input buffer for REQ other than ReqWB
   * - REQ_WB_DEPTH
     - 4
     - 1 to 16
     - Slice input buffer for ReqWB
   * - RSP_IN_DEPTH
     - 8
     - 1 to 16
     - Slice input buffer for client-to-home RSP
   * - DAT_IN_DEPTH
     - 8
     - 1 to 16
     - Slice input buffer for client-to-home DAT

The quantities derived from the parameters are listed below. They are the
localparams of shn_cfg.vh.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Name
     - Value
     - Default configuration
   * - WORDS
     - LINE_BYTES / 4
     - 16
   * - CHUNKS
     - LINE_BYTES / 32
     - 2
   * - GRANULES
     - LINE_BYTES / 8
     - 8
   * - LINE_SHIFT
     - log2(LINE_BYTES)
     - 6
   * - SET_W
     - log2(NUM_SETS)
     - 9
   * - WAY_W
     - log2(NUM_WAYS)
     - 4
   * - LADDR_W
     - PADDR_WIDTH - LINE_SHIFT
     - 42
   * - TAG_W
     - LADDR_W - SET_W
     - 33
   * - TRK_W
     - ceil(log2(NUM_TRACKERS))
     - 6
   * - CLIENT_W
     - ceil(log2(NUM_CLIENTS))
     - 5

The capacity of a slice is NUM_SETS x NUM_WAYS x LINE_BYTES, which is 512 KiB
per slice and 4 MiB in all for the full-size configuration and 64 KiB for the
layout configuration.

1.2 Builds
----------

Two builds of the same RTL are shipped. They differ as shown below.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Item
     - Full build
     - Accelerator-only build
   * - SHARERS_EN
     - 1
     - 0
   * - Sharer directory RAM and logic
     - present
     - not generated
   * - shn_mesi_tu in the file list
     - yes
     - no
   * - shn_gpu_tu in the file list
     - yes
     - yes
   * - LINE_OWNERS
     - set by the integrator, one bit for each client behind shn_mesi_tu
     - 0 (default)
   * - ReqS
     - served
     - answered RspErr ERR_REQS_OFF at ingress
   * - Line state S, Inv and forwarded ReqS
     - used
     - never occur
   * - CFG1 bit 16
     - 1
     - 0

The flit formats, register map and every other rule are the same in both
builds. The S_CAPABLE register exists in both and has no effect in the
accelerator-only build.

1.3 Data layout
---------------

Words are 32 bits. Word i of a line holds bytes 4i to 4i + 3 of the line, and
the line is little-endian, so byte b of word i is bits [32i + 8b +: 8] of the
line. A chunk is 32 bytes (chunk c holds words 8c to 8c + 7) and is the unit of
one DAT flit and one AXI beat. A granule is 64 bits (granule g holds words 2g
and 2g + 1) and is the unit of SECDED and of poison. A word mask has bit i for
word i. On the link it is 32 bits wide and its bits at and above WORDS must be
zero.

The line address (laddr) of a physical address is the address shifted right by
LINE_SHIFT. On the link it is carried in 46 bits. Inside a slice it is LADDR_W
bits, and a link line address with a non-zero bit at or above LADDR_W is
rejected (section 8.1).

2 Ports
=======

2.1 shn_llc
-----------

Every link and AXI4 port is one bus per slice, packed as
[NUM_SLICES*W-1:0] with slice s at [s*W +: W], where W is the width given
below. Flit widths are fixed (section 4) so that one network serves every
build. The APB port and irq are shared by all slices.

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

   * - Port
     - Dir
     - Width per slice
     - Description
   * - clk
     - in
     - 1 (shared)
     - Clock, 400 MHz in the reference flow
   * - rst_n
     - in
     - 1 (shared)
     - Active-low asynchronous reset
   * - lnk_rdy_o
     - out
     - 1
     - Slice link-ready level
   * - lnk_rdy_i
     - in
     - 1
     - Peer link-ready level
   * - lnk_req_valid
     - in
     - 1
     - REQ flit valid, client to home
   * - lnk_req_flit
     - in
     - REQ_W (99)
     - REQ flit
   * - lnk_req_crd_gen
     - out
     - 1
     - Credit pulse, general REQ pool
   * - lnk_req_crd_wb
     - out
     - 1
     - Credit pulse, writeback REQ pool
   * - lnk_rspi_valid
     - in
     - 1
     - RSP flit valid, client to home
   * - lnk_rspi_flit
     - in
     - RSP_W (63)
     - RSP flit, client to home
   * - lnk_rspi_crd
     - out
     - 1
     - Credit pulse for client-to-home RSP
   * - lnk_dati_valid
     - in
     - 1
     - DAT flit valid, client to home
   * - lnk_dati_flit
     - in
     - DAT_W (330)
     - DAT flit, client to home
   * - lnk_dati_crd
     - out
     - 1
     - Credit pulse for client-to-home DAT
   * - lnk_fwd_valid
     - out
     - 1
     - FWD flit valid, home to client
   * - lnk_fwd_flit
     - out
     - FWD_W (96)
     - FWD flit
   * - lnk_fwd_crd
     - in
     - 1
     - Credit pulse for FWD
   * - lnk_rspo_valid
     - out
     - 1
     - RSP flit valid, home to client
   * - lnk_rspo_flit
     - out
     - RSP_W (63)
     - RSP flit, home to client
   * - lnk_rspo_crd
     - in
     - 1
     - Credit pulse for home-to-client RSP
   * - lnk_dato_valid
     - out
     - 1
     - DAT flit valid, home to client
   * - lnk_dato_flit
     - out
     - DAT_W (330)
     - DAT flit, home to client
   * - lnk_dato_crd
     - in
     - 1
     - Credit pulse for home-to-client DAT
   * - axi_awvalid, axi_awready
     - out, in
     - 1, 1
     - AXI4 write address handshake
   * - axi_awid
     - out
     - 6
     - Victim buffer index
   * - axi_awaddr
     - out
     - PADDR_WIDTH
     - Line byte address
   * - axi_awlen, axi_awsize, axi_awburst
     - out
     - 8, 3, 2
     - CHUNKS - 1, 5 (32 bytes), INCR
   * - axi_wvalid, axi_wready
     - out, in
     - 1, 1
     - AXI4 write data handshake
   * - axi_wdata, axi_wstrb
     - out
     - 256, 32
     - Beat data, strobes all ones
   * - axi_wlast
     - out
     - 1
     - Last beat of the burst
   * - axi_wuser
     - out
     - 4
     - Bit g marks granule g of the beat poisoned
   * - axi_bvalid, axi_bready
     - in, out
     - 1, 1
     - AXI4 write response handshake
   * - axi_bid, axi_bresp
     - in
     - 6, 2
     - Write response ID and code
   * - axi_arvalid, axi_arready
     - out, in
     - 1, 1
     - AXI4 read address handshake
   * - axi_arid
     - out
     - 6
     - Tracker index
   * - axi_araddr
     - out
     - PADDR_WIDTH
     - Line byte address
   * - axi_arlen, axi_arsize, axi_arburst
     - out
     - 8, 3, 2
     - CHUNKS - 1, 5 (32 bytes), INCR
   * - axi_rvalid, axi_rready
     - in, out
     - 1, 1
     - AXI4 read data handshake
   * - axi_rid, axi_rdata, axi_rresp
     - in
     - 6, 256, 2
     - Read ID, beat data and response
   * - axi_rlast
     - in
     - 1
     - Last beat of the burst
   * - axi_ruser
     - in
     - 4
     - Bit g marks granule g of the beat poisoned
   * - apb_psel, apb_penable, apb_pwrite
     - in
     - 1 each (shared)
     - APB4 control
   * - apb_paddr
     - in
     - 12 (shared)
     - Byte address
   * - apb_pwdata, apb_pstrb
     - in
     - 32, 4 (shared)
     - Write data and byte strobes
   * - apb_pprot
     - in
     - 3 (shared)
     - Ignored
   * - apb_prdata
     - out
     - 32 (shared)
     - Read data
   * - apb_pready, apb_pslverr
     - out
     - 1, 1 (shared)
     - Transfer done, transfer error
   * - irq
     - out
     - 1 (shared)
     - Level interrupt, active high

2.2 Translation units
---------------------

The translation units shn_mesi_tu and shn_gpu_tu are separate top modules,
one instance per client, placed on the client side of the network. Each has an
L1-side port and a client link. The client link mirrors a slice link and keeps
every rule of section 3 from the client side, except that a unit withholds its
FWD credits in phase B of a reset alone (section 11). Its ports, common to both
units, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 16 46

   * - Port
     - Dir
     - Width
     - Description
   * - clk, rst_n
     - in
     - 1, 1
     - Clock, and active-low reset of the unit, asserted asynchronously and
       released synchronously to clk (the unit has no reset synchronizer)
   * - lnk_rdy_o, lnk_rdy_i
     - out, in
     - 1, 1
     - Unit and peer link-ready levels. lnk_rdy_o is low in reset and for the
       first 3 cycles after rst_n rises, so a reset of one cycle still keeps
       it low for the minimum of section 3.2.
   * - lnk_req_valid, lnk_req_flit
     - out
     - 1, REQ_W
     - REQ to the home
   * - lnk_req_crd_gen, lnk_req_crd_wb
     - in
     - 1, 1
     - REQ credits, general and writeback pools
   * - lnk_rspo_valid, lnk_rspo_flit
     - out
     - 1, RSP_W
     - Answers to forwards and Inv
   * - lnk_rspo_crd
     - in
     - 1
     - Credit for lnk_rspo
   * - lnk_dato_valid, lnk_dato_flit
     - out
     - 1, DAT_W
     - Payloads and FwdData
   * - lnk_dato_crd
     - in
     - 1
     - Credit for lnk_dato
   * - lnk_fwd_valid, lnk_fwd_flit
     - in
     - 1, FWD_W
     - Forwards and Inv from the home
   * - lnk_fwd_crd
     - out
     - 1
     - Credit for FWD
   * - lnk_rspi_valid, lnk_rspi_flit
     - in
     - 1, RSP_W
     - Responses and DataPull from the home
   * - lnk_rspi_crd
     - out
     - 1
     - Credit for lnk_rspi
   * - lnk_dati_valid, lnk_dati_flit
     - in
     - 1, DAT_W
     - Data responses from the home
   * - lnk_dati_crd
     - out
     - 1
     - Credit for lnk_dati

On the L1 side a valid and ready pair transfers in each cycle both are high.
Once raised, l1_snp_valid and l1_inv_valid stay high, with their fields
unchanged, until the transfer.
Response and snoop-answer strobes without a ready (l1_rsp_valid,
l1_sna_valid) carry one transfer per cycle in which they are high, and the L1
must take them. The opcodes are the localparams of shn_tu.vh.

The parameters of shn_mesi_tu are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Parameter
     - Default
     - Meaning
   * - CLIENT_ID
     - 0
     - Client ID sent as src
   * - NUM_SLICES, LINE_BYTES, PADDR_WIDTH
     - 8, 64, 48
     - As shn_llc
   * - LINES_IN_FLIGHT
     - 4
     - Lines with an outstanding request, one request per line
   * - WB_DEPTH
     - 2
     - Writeback buffers, each kept until RspWB
   * - L1_ID_W
     - 8
     - Width of the L1 request ID
   * - FWD_DEPTH, RSP_DEPTH, DAT_DEPTH
     - 4, 4, 8
     - Receive buffers for FWD, RSP and DAT

The L1-side ports of shn_mesi_tu are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Port
     - Dir
     - Width
     - Description
   * - l1_req_valid, l1_req_ready
     - in, out
     - 1, 1
     - L1 request handshake
   * - l1_req_op
     - in
     - 2
     - MTU_OP_GETS 0 (ReqS), MTU_OP_GETM 1 and MTU_OP_UPGRADE 2 (ReqO+data
       for the line), MTU_OP_PUTM 3 (ReqWB for the line)
   * - l1_req_laddr
     - in
     - LADDR_W
     - Line address
   * - l1_req_id
     - in
     - L1_ID_W
     - Returned in l1_rsp_id
   * - l1_req_data
     - in
     - LINE_BYTES x 8
     - Line data of PutM
   * - l1_req_poison
     - in
     - LINE_BYTES / 8
     - Bit g marks granule g of l1_req_data poisoned (PutM only)
   * - l1_rsp_valid
     - out
     - 1
     - Response strobe
   * - l1_rsp_id
     - out
     - L1_ID_W
     - ID of the request answered
   * - l1_rsp_op
     - out
     - 2
     - MTU_RSP_S 0, MTU_RSP_M 1, MTU_RSP_PUT 2
   * - l1_rsp_data
     - out
     - LINE_BYTES x 8
     - Line data for S and M, and the returned line of a refused PutM
   * - l1_rsp_install
     - out
     - 1
     - For S and M, 0 when the L1 must use the data once and not install it
       (an Inv met the outstanding GetS). For a refused PutM, 1 when the L1
       still owns the line and must install it again in M.
   * - l1_rsp_err
     - out
     - 1
     - The request was refused with RspErr
   * - l1_rsp_poison
     - out
     - LINE_BYTES / 8
     - Bit g marks granule g of l1_rsp_data poisoned
   * - l1_snp_valid, l1_snp_ready
     - out, in
     - 1, 1
     - Snoop handshake
   * - l1_snp_op
     - out
     - 2
     - MTU_SNP_INV 0 (Inv), MTU_SNP_READ 1 (forwarded ReqV, L1 keeps M),
       MTU_SNP_DOWN 2 (forwarded ReqS, M to S), MTU_SNP_TAKE 3 (forwarded
       ReqO, ReqO+data or RvkO, L1 gives up the line)
   * - l1_snp_laddr
     - out
     - LADDR_W
     - Line address of the snoop
   * - l1_sna_valid
     - in
     - 1
     - Snoop answer strobe
   * - l1_sna_had
     - in
     - 1
     - The L1 held the line
   * - l1_sna_data
     - in
     - LINE_BYTES x 8
     - Line data for READ, DOWN and TAKE
   * - l1_sna_poison
     - in
     - LINE_BYTES / 8
     - Bit g marks granule g of l1_sna_data poisoned (READ, DOWN and TAKE)
   * - mtu_proto_err
     - out
     - 1
     - Sticky, set on a malformed or unexpected message from the home
   * - mtu_quiesce
     - in
     - 1
     - Quiesce request, synchronous to clk, held high from the start of a
       reset of the unit alone until rst_n is asserted (section 11). From the
       cycle after it is first seen high, l1_req_ready is low for GetS, GetM
       and upgrades. PutM is still taken.
   * - mtu_quiet
     - out
     - 1
     - Registered. High while the unit can be reset, at the end of phase B of
       section 11. It falls in the cycle after mtu_quiesce falls.

The parameters of shn_gpu_tu are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Parameter
     - Default
     - Meaning
   * - CLIENT_ID
     - 0
     - Client ID sent as src
   * - NUM_SLICES, LINE_BYTES, PADDR_WIDTH
     - 8, 64, 48
     - As shn_llc
   * - MISS_ENTRIES
     - 8
     - Outstanding ReqV
   * - LOAD_ENTRIES
     - 16
     - L1 loads waiting on those ReqV
   * - WRITE_ENTRIES
     - 8
     - Outstanding ReqWT and ReqWT+data
   * - L1_ID_W
     - 8
     - Width of the L1 access ID
   * - FWD_DEPTH, RSP_DEPTH, DAT_DEPTH
     - 2, 8, 8
     - Receive buffers for FWD, RSP and DAT

The L1-side ports of shn_gpu_tu are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Port
     - Dir
     - Width
     - Description
   * - l1_acc_valid, l1_acc_ready
     - in, out
     - 1, 1
     - L1 access handshake
   * - l1_acc_op
     - in
     - 3
     - GTU_OP_LOAD 0 (ReqV), GTU_OP_STORE 1 (ReqWT), GTU_OP_ATOMIC 2
       (ReqWT+data), GTU_OP_ACQUIRE 3 (acquire, with a load of the named
       words when wmask is non-zero), GTU_OP_RELEASE 4 (release fence)
   * - l1_acc_laddr
     - in
     - LADDR_W
     - Line address
   * - l1_acc_wmask
     - in
     - WORDS
     - Named words
   * - l1_acc_be
     - in
     - LINE_BYTES
     - Byte enables of a store
   * - l1_acc_data
     - in
     - LINE_BYTES x 8
     - Store data or atomic operand, with the CAS compare value at chunk
       word index XOR 4
   * - l1_acc_amo_op, l1_acc_amo_size
     - in
     - 3, 1
     - As amo and amosz of REQ
   * - l1_acc_id
     - in
     - L1_ID_W
     - Returned in l1_rsp_id
   * - l1_rsp_valid
     - out
     - 1
     - Response strobe
   * - l1_rsp_id, l1_rsp_op
     - out
     - L1_ID_W, 3
     - ID and opcode of the access answered
   * - l1_rsp_data, l1_rsp_wmask
     - out
     - LINE_BYTES x 8, WORDS
     - Load data or old atomic value, and the words carried
   * - l1_rsp_install
     - out
     - 1
     - 0 when the load was outstanding across an acquire, so the L1 uses the
       data once and does not install it
   * - l1_rsp_err, l1_rsp_poison
     - out
     - 1, 1
     - Refused with RspErr, data holds a poisoned granule (see below)
   * - l1_inv_valid, l1_inv_ready
     - out, in
     - 1, 1
     - Invalidate every valid line of the L1 (acquire)
   * - gtu_proto_err
     - out
     - 1
     - Sticky, set when a forward or Inv reaches the unit or a flit is dropped
   * - gtu_quiesce
     - in
     - 1
     - Quiesce request, as mtu_quiesce. From the cycle after it is first seen
       high, l1_acc_ready is low for every access.
   * - gtu_quiet
     - out
     - 1
     - As mtu_quiet, and also with no fence in progress and no
       invalidate-all or response pending on the L1 port

The MESI unit maps GetS to ReqS, GetM and upgrades to ReqO+data for the whole
line and PutM to ReqWB for the whole line. It never grants E and keeps one
request per line. The home must treat the unit's client as a line-granular
owner (its LINE_OWNERS bit set, section 6.4), so every forward that moves
ownership names every word of the line. The default LINE_OWNERS is zero, so
the integrator of the full build sets the bit of each client behind
shn_mesi_tu. GPU units and accelerators keep their bits clear and own single
words. The forwards and Inv of the home reach the
L1 as the snoops listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - FWD
     - Snoop
     - Answer to the home when the L1 held the line
   * - ReqV
     - READ
     - FwdData of the named words. The L1 keeps M.
   * - ReqS
     - DOWN
     - FwdData of every word with keep_shared set. The L1 keeps S.
   * - ReqO
     - TAKE
     - FwdAck. The L1 drops the line.
   * - ReqO+data, RvkO
     - TAKE
     - FwdData of every word. The L1 drops the line.
   * - Inv
     - INV
     - InvAck. The L1 drops its S copy.

A snoop other than INV that finds no line (l1_sna_had = 0) is answered
NotOwner. A forward for a line whose PutM is outstanding is answered from the
writeback copy without a snoop (rule 3 of section 7), and a forwarded ReqS
answered this way does not set keep_shared. A forward for a line whose
ReqO+data is outstanding is held until the response arrives and keeps its FWD
credit (rule 6 of section 7). Held forwards and the forward queue share the
FWD_DEPTH credits, so the hold store never overflows.

Poison is carried per granule. The unit returns the poison bits of the fill
flits of RspS or RspO+data in l1_rsp_poison, and the L1 installs a poisoned
line like any other. The L1 keeps the marks with the line and returns them in
l1_req_poison with PutM and in l1_sna_poison with the answer to READ, DOWN and
TAKE. It may clear a mark only after it has written every byte of that
granule. The unit copies the marks into the poison field of the Payload and
FwdData flits, a forward answered from the writeback copy included, so the
home stores those granules poisoned (section 8.4).

A PutM refused with RspErr is answered on the L1 port with l1_rsp_op
MTU_RSP_PUT and l1_rsp_err set, and with the written-back line and its marks
in l1_rsp_data and l1_rsp_poison. When no ReqO, ReqO+data, RvkO or ReqS was
answered from the writeback copy while the PutM was outstanding,
l1_rsp_install is 1. The L1 then still owns the line and must install it again
in M with that data and those marks. Otherwise l1_rsp_install is 0, and the
L1 keeps nothing. Section 8.6 gives the rule for every client.

A forward is malformed in the cases listed below.

* op is 6 or 7, or dst is not CLIENT_ID.
* laddr has a bit set at or above LADDR_W, or slice is not the home slice of
  laddr.
* wmask is zero or has a bit set at or above WORDS.
* It is a ReqO, ReqO+data, RvkO or ReqS whose wmask does not name every word
  of the line.

A malformed forward is answered NotOwner without a snoop and sets
mtu_proto_err. The last case can reach the unit only from a home whose
LINE_OWNERS bit for the unit is clear, which the rule above forbids, and the
unit's bound checker asserts that it is handled this way. An RSP or DAT flit
that names no outstanding request of the unit or that was routed to another
unit (client is not CLIENT_ID), a DAT flit of the wrong kind or out of range
for its request, and a DataPull from a slice that is not the home of its line
or that finds the payload queue full are dropped and set mtu_proto_err.

The GPU unit maps loads to ReqV, stores
to ReqWT and atomics to ReqWT+data. No access behind an acquire or release is
taken until it completes. A release completes when every earlier store and
atomic has been answered. An acquire waits for its own load and every earlier
atomic, then invalidates every valid line of the L1. A ReqV outstanding when
the acquire is taken serves its loads without being installed, and so does a
ReqV outstanding when a store or atomic to its line is taken. The GPU L1 has no O state and
never becomes a sharer, so the unit answers any forward or RvkO with NotOwner
and any Inv with InvAck, and raises gtu_proto_err. The flits listed below
are dropped with no effect on any request, and each also sets gtu_proto_err.

* An RSP flit that names no outstanding request of the unit, that was routed
  to another unit (client is not CLIENT_ID) or whose opcode does not answer
  its request.
* A DataPull whose slice is not the home slice of its request, or that finds
  the payload queue full.
* A DAT flit of the wrong kind for its request, or out of range for it (its
  chunk holds no word that the request names).

The GPU unit sets l1_rsp_poison on a load or acquire response when any DAT
flit of the RspV that serves it had a poison bit set, and on an atomic
response when the RspWT+data flit had one. Load data with l1_rsp_poison set
has l1_rsp_install 0, so the L1 uses it once and never installs it. The unit
sends no ReqWB, so the rule of section 8.6 does not concern it.

3 Link
======

3.1 Channels and credits
------------------------

A slice link has one channel per message class and direction. A slice
receives REQ, RSP and DAT and sends FWD, RSP and DAT. A client link is the
mirror image. The channels of a slice link are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 18 34 34

   * - Class
     - Direction
     - Flit and valid
     - Credit
   * - REQ
     - client to home
     - lnk_req_flit, lnk_req_valid
     - lnk_req_crd_gen (general pool), lnk_req_crd_wb (ReqWB pool)
   * - RSP
     - client to home
     - lnk_rspi_flit, lnk_rspi_valid
     - lnk_rspi_crd
   * - DAT
     - client to home
     - lnk_dati_flit, lnk_dati_valid
     - lnk_dati_crd
   * - FWD
     - home to client
     - lnk_fwd_flit, lnk_fwd_valid
     - lnk_fwd_crd
   * - RSP
     - home to client
     - lnk_rspo_flit, lnk_rspo_valid
     - lnk_rspo_crd
   * - DAT
     - home to client
     - lnk_dato_flit, lnk_dato_valid
     - lnk_dato_crd

A flit is transferred in every cycle in which its valid is high. There is no
ready signal. A request is accepted in the cycle in which its REQ flit is
transferred, and every time in this document that counts from acceptance
counts from that cycle. A sender keeps one credit counter per channel, and for
REQ one per pool, and presents a flit only when the counter is non-zero.
Sending consumes one credit. A credit is returned as a one-cycle pulse on the credit
wire, and each pulse is worth one credit. A receiver returns the credit of an
entry when it frees the entry. A sender counter holds at most 16 credits, so
the receive buffer behind any channel has at most 16 entries.

REQ has two credit pools that share one flit bus. A ReqWB flit consumes a
writeback credit and goes to the slice's writeback buffer (REQ_WB_DEPTH
entries). Every other REQ flit, including one with the reserved opcode 7,
consumes a general credit and goes to the general buffer (REQ_GEN_DEPTH
entries).

Deadlock freedom rests on the rules below, which the block and every client
must keep.

* Dependencies run from REQ to FWD and from FWD to client-to-home RSP and DAT,
  never back.
* The home always sinks RSP and DAT, because every such flit names a tracker
  whose line buffer is reserved.
* A client always sinks RSP and DAT, because it reserved room when it sent
  the request.
* A client holds a FWD only as section 7 allows, and never holds an Inv.
* ReqWB has its own pool, buffer and reserved tracker, so a writeback never
  waits behind a request that has no tracker.

3.2 Link-ready levels
---------------------

Each end drives a link-ready level (lnk_rdy_o from the slice, lnk_rdy_i from
the peer). The link is up while both levels are high. The rules are listed
below.

* A slice holds lnk_rdy_o low in reset and until its tag walk has finished
  (section 11), and then holds it high until the next reset.
* While either level is low a sender clears its credit counters and takes no
  new flit. A credit that arrives while the level of the receiving end is low
  is discarded. A flit taken in the cycle the level falls still appears on
  the link one cycle later.
* Once a level falls, it stays low for at least 3 cycles. The slice keeps its
  own level low for the whole tag walk, so this is a rule for the peer.
* A receiver returns credits only while both levels are high. From the second
  cycle in which both are high it returns one credit per free entry of each
  buffer, one pulse per cycle per credit wire, and after that one credit per
  entry it frees. A credit owed for an entry freed while the link was down is
  therefore returned when the link comes up, and none is returned twice. The
  one exception is a client in phase B of a reset alone (section 11), which
  returns no FWD credit until it leaves phase B. It then returns the credits
  owed for its free FWD entries under the same rule.
* Out of reset, a receiver takes every flit presented to it, whether or not
  the link is up. A flit sent with a credit just before a level fell has a
  reserved entry and is kept. With one register stage on the link it can
  reach the receiver as late as the cycle in which the receiver's level rises
  again. A flit that finds its buffer full was sent without a credit. It is
  dropped, and the bound checkers flag it as an error.

The slice and the translation units register lnk_rdy_i before it gates a
credit or clears a counter, so no path runs from lnk_rdy_i to an output. The
rules above apply to each end as it sees the levels, and such an end acts on a
change of the peer level one cycle after its pins. In the first cycle the peer
level is low at its pins it can still take a flit with a credit it holds, and
still return a credit. The flit has a reserved entry at the peer. The credit
reaches the peer while the peer level is still low, which the 3-cycle minimum
ensures, and the peer discards it.

The peer attaches directly to the link. Levels, flits and credits must cross
the link with the same delay, of zero or one register stage. With one register
stage, a low pulse of 1 or 2 cycles lets a credit sent before the fall be
counted after the rise, which overfills a buffer. The 3-cycle minimum above
prevents this, and it also covers the register on lnk_rdy_i. The proofs of
make formal check the link both ways, with the 3-cycle minimum assumed for
the registered case, and show that a 2-cycle minimum is not enough.

3.3 Network
-----------

The network and the client L1s are outside the block. The rules the network
must keep are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Rule
   * - REQ routing
     - To slice shn_home_slice(laddr) of the flit
   * - FWD routing
     - To client dst of the flit
   * - Home-to-client RSP and DAT routing
     - To client client of the flit
   * - Client-to-home RSP and DAT routing
     - To slice slice of the flit
   * - Order
     - Flits of one class from one source to one destination are delivered in
       the order sent. The protocol itself needs this only for the general
       requests of one client, and the flits of one DAT message rely on it. No
       order is needed between classes, between sources or between
       destinations.
   * - Loss
     - None while the link is up
   * - Waiting flits
     - A flit for a client whose level is low, or for which the network holds
       no credit of its class, is kept and delivered once the link is up and
       a credit is there. It never blocks flits to other destinations.
   * - Register stages
     - A register stage between a client and the network belongs to the
       network and is not reset by a reset of that client alone, so a flit
       that has left the client is delivered

A flit with a client or slice field that names no endpoint (possible only in
RspErr ERR_SRC, section 8.1) is discarded by the network.

4 Messages
==========

4.1 Common fields
-----------------

Flit layouts are fixed at the widest legal configuration. The fields that
several classes share are defined once below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning
   * - laddr
     - Line address, 46 bits
   * - wmask
     - Word mask, 32 bits, bit i for word i
   * - src, client, dst
     - Client ID. In REQ the requester. In home-to-client RSP and DAT the
       client the flit goes to. In client-to-home RSP and DAT the client that
       sends it. In FWD the client the flit goes to.
   * - slice
     - Slice ID. In home-to-client flits the sending slice. In client-to-home
       RSP and DAT the slice the flit goes to, copied from the FWD or
       DataPull being answered.
   * - txn
     - Transaction ID chosen by the requester. A client keeps the txn of each
       of its outstanding requests unique. Every home-to-client RSP and DAT
       for a request carries its txn.
   * - trk
     - Tracker index in the slice. Carried by FWD and DataPull and copied into
       their answers. Informational in other home-to-client flits.

Fields that a message does not use are sent as zero and ignored on receipt.

4.2 REQ
-------

REQ is 99 bits (REQ_W). Its fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - [2:0]
     - op
     - Request opcode
   * - [3]
     - gran
     - 0 word (GRAN_WORD), 1 line (GRAN_LINE)
   * - [35:4]
     - wmask
     - Named words
   * - [81:36]
     - laddr
     - Line address
   * - [86:82]
     - src
     - Requester
   * - [94:87]
     - txn
     - Transaction ID
   * - [97:95]
     - amo
     - Atomic operation of ReqWT+data
   * - [98]
     - amosz
     - Atomic size, 0 for 32 bits, 1 for 64 bits

The request opcodes are listed below. A request with gran = line must name
every word of the line.

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 54

   * - op
     - Request
     - Pool
     - Purpose
   * - 0
     - ReqV
     - general
     - Read the named words, no state kept for the requester
   * - 1
     - ReqS
     - general
     - Read the line and become a sharer (line granularity only)
   * - 2
     - ReqWT
     - general
     - Write the enabled bytes of the named words through to the home
   * - 3
     - ReqO
     - general
     - Take ownership of the named words, no data
   * - 4
     - ReqWT+data
     - general
     - Atomic on one word or an aligned word pair, performed at the home
   * - 5
     - ReqO+data
     - general
     - Take ownership of the named words with their data
   * - 6
     - ReqWB
     - writeback
     - Write owned words back and give up their ownership
   * - 7
     - reserved
     - general
     - Answered RspErr ERR_OPCODE

4.3 FWD
-------

FWD is 96 bits (FWD_W). The home sends it to a client that owns or shares
data. Its fields and opcodes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - [2:0]
     - op
     - Forward opcode
   * - [7:3]
     - dst
     - Client the forward goes to
   * - [11:8]
     - slice
     - Sending slice
   * - [57:12]
     - laddr
     - Line address
   * - [89:58]
     - wmask
     - Words the forward concerns (all words of the line for Inv)
   * - [95:90]
     - trk
     - Tracker that waits for the answer

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - op
     - Forward
     - Sent when
   * - 0
     - ReqV
     - A ReqV names words that dst owns. dst keeps ownership.
   * - 1
     - ReqO
     - A ReqO names words that dst owns and, if dst is a line-granular
       owner, every word it owns in the line. Ownership moves to the
       requester.
   * - 2
     - ReqO+data
     - As ReqO, for a ReqO+data. Ownership and data move.
   * - 3
     - ReqS
     - A ReqS finds every word of the line owned by dst, which is
       S-capable
   * - 4
     - RvkO
     - The home takes back ownership of the named words (before ReqWT,
       ReqWT+data, ReqS or an eviction, and before a ReqO or ReqO+data that
       names only part of a line-granular owner's words, section 6.4)
   * - 5
     - Inv
     - dst is a sharer of the line and must drop its S copy

Opcodes 6 and 7 are not used.

4.4 RSP
-------

RSP is 63 bits (RSP_W) in both directions. Its fields and opcodes are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - op
     - Response opcode
   * - [8:4]
     - client
     - Client (section 4.1)
   * - [12:9]
     - slice
     - Slice (section 4.1)
   * - [20:13]
     - txn
     - Transaction ID of the request (home to client), zero (client to home)
   * - [26:21]
     - trk
     - Tracker
   * - [58:27]
     - wmask
     - The wmask of the request in home-to-client flits, the wmask of the FWD
       being answered in client-to-home flits (zero for InvAck)
   * - [62:59]
     - err
     - Error code of RspErr, zero otherwise

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 54

   * - op
     - Message
     - Direction
     - Meaning
   * - 0
     - RspO
     - home to client
     - Ownership of the named words granted (answers ReqO)
   * - 1
     - RspWT
     - home to client
     - ReqWT performed
   * - 2
     - RspWB
     - home to client
     - ReqWB performed
   * - 3
     - DataPull
     - home to client
     - Send the payload of request txn for tracker trk
   * - 4
     - RspErr
     - home to client
     - Request refused with code err, nothing performed
   * - 8
     - FwdAck
     - client to home
     - Ownership given up, no data (answers a forwarded ReqO)
   * - 9
     - InvAck
     - client to home
     - S copy dropped (answers Inv)
   * - 10
     - NotOwner
     - client to home
     - The client owns none of the named words

Opcodes 5 to 7 and 11 to 15 are not used.

4.5 DAT
-------

DAT is 330 bits (DAT_W) in both directions and carries one chunk. Its fields
and opcodes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Bits
     - Field
     - Meaning
   * - [2:0]
     - op
     - Data opcode
   * - [7:3]
     - client
     - Client (section 4.1)
   * - [11:8]
     - slice
     - Slice (section 4.1)
   * - [19:12]
     - txn
     - Transaction ID of the request (responses and payloads), zero in FwdData
   * - [25:20]
     - trk
     - Tracker
   * - [27:26]
     - chunk
     - Chunk index in the line
   * - [35:28]
     - wval
     - Bit i marks word 8 x chunk + i as carried
   * - [67:36]
     - be
     - Byte enables, bit k for byte k of the chunk
   * - [68]
     - last
     - Final flit of the message
   * - [72:69]
     - poison
     - Bit g marks granule 4 x chunk + g poisoned
   * - [73]
     - keep_shared
     - FwdData answering a forwarded ReqS: the client kept an S copy
   * - [329:74]
     - data
     - Chunk data, byte k at bits [8k +: 8] of the field

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 54

   * - op
     - Message
     - Direction
     - Meaning
   * - 0
     - RspV
     - home to client
     - Data of the named words (answers ReqV)
   * - 1
     - RspS
     - home to client
     - Data of the whole line (answers ReqS)
   * - 2
     - RspO+data
     - home to client
     - Ownership and data of the named words (answers ReqO+data)
   * - 3
     - RspWT+data
     - home to client
     - Old value of the atomic (answers ReqWT+data)
   * - 4
     - Payload
     - client to home
     - Data of ReqWT, ReqWT+data or ReqWB, sent after DataPull
   * - 5
     - FwdData
     - client to home
     - Data of the named words, answering a forward or RvkO

Opcodes 6 and 7 are not used.

A DAT message has one flit for each chunk that holds a carried word, in
ascending chunk order, with last set on the final flit only. RspS carries
every chunk. The lanes of words that are not carried are undefined and must
be ignored. In home-to-client flits be is set for every byte of every carried
word. Flits of different messages may interleave on a channel, and a receiver
reassembles them by txn at a client and by trk at the home.

4.6 Responses
-------------

Every request that is accepted gets exactly one final response, listed below.
ReqWT, ReqWT+data and ReqWB also get one DataPull before it (section 4.7). A
request refused for any reason gets RspErr instead of its final response.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Request
     - Final response
     - Content
   * - ReqV
     - DAT RspV
     - One flit per chunk holding a named word, wval = named words
   * - ReqS
     - DAT RspS
     - Every chunk, wval all ones
   * - ReqWT
     - RSP RspWT
     - wmask of the request
   * - ReqO
     - RSP RspO
     - wmask of the request
   * - ReqWT+data
     - DAT RspWT+data
     - One flit, the chunk of the named word or pair, old value
   * - ReqO+data
     - DAT RspO+data
     - One flit per chunk holding a named word, wval = named words
   * - ReqWB
     - RSP RspWB
     - wmask of the request, whatever was written
   * - any
     - RSP RspErr
     - err code, wmask of the request

4.7 Payload pull
----------------

The home pulls payloads, so a payload never waits for a tracker. After a
ReqWT, ReqWT+data or ReqWB is given a tracker, the home sends one DataPull with
the request's txn and wmask and trk set to the tracker. The client answers with
DAT Payload flits carrying the same trk and txn, one flit for each chunk that
holds a named word, with wval set for the named words of the chunk, and with
poison set for any granule whose data the client knows to be bad.

The request enters the tag pipeline only after its last payload flit has
arrived, so its final response, RspErr included, always follows its payload. A
request refused at ingress gets no DataPull and its client sends no payload.

In a Payload flit be marks the bytes to write. ReqWT writes exactly the
enabled bytes of its named words, so a byte store never overwrites its
neighbours. A ReqWB payload must enable every byte of every named word, and a
ReqWT+data payload every byte of the named word or pair and, for CAS, of the
compare lanes.

4.8 Atomics
-----------

ReqWT+data carries one atomic in amo and amosz. The operations are listed
below. Arithmetic wraps in two's complement, and the 64-bit value of the pair
at words 2k and 2k + 1 is {word 2k + 1, word 2k}.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - amo
     - Operation
     - New value
   * - 0
     - SWAP
     - operand
   * - 1
     - CAS
     - operand if old = compare, else old
   * - 2
     - ADD
     - old + operand
   * - 3
     - SMIN
     - signed minimum of old and operand
   * - 4
     - SMAX
     - signed maximum of old and operand
   * - 5
     - UMIN
     - unsigned minimum of old and operand
   * - 6
     - UMAX
     - unsigned maximum of old and operand
   * - 7
     - reserved
     - Answered RspErr ERR_AMO_OP

A 32-bit atomic names exactly one word. A 64-bit atomic names exactly the
aligned pair 2k and 2k + 1. The payload is one flit for the chunk of the named
word. The operand sits in the lanes of the named word or pair. For CAS the
compare value sits in the same flit at chunk word index i XOR 4, where i is the
chunk word index of the named word (for a pair, at i XOR 4 and (i + 1) XOR 4).
The compare lanes are not marked in wval. RspWT+data returns the old value
in the lanes of the named word or pair.

The atomic is performed at the home on the value that is current in the
word's order (section 6.5). If the stored granule is poisoned, RspWT+data
returns the old value with poison set. If the stored granule or the payload
granule that holds the operand is poisoned, the granule is poisoned after the
atomic. An atomic never clears poison.

4.9 Forward answers
-------------------

Every FWD is answered with exactly one message, listed below. The answer
carries the FWD's slice and trk and the answering client in client. FwdData
carries one flit for each chunk that holds a word of the FWD's wmask, with
wval set for all of them, and be is ignored. Its poison bits are set as for
a Payload (rule 14 of section 7).

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - FWD
     - Answer
     - Client action
   * - ReqV
     - DAT FwdData
     - Sends the named words and keeps them owned
   * - ReqO
     - RSP FwdAck
     - Gives up ownership of the named words and keeps no copy
   * - ReqO+data
     - DAT FwdData
     - Sends the named words and gives up their ownership
   * - ReqS
     - DAT FwdData
     - Sends the named words, gives up ownership, and sets keep_shared on
       every flit if it keeps the line in S (rule 11 of section 7)
   * - RvkO
     - DAT FwdData
     - Sends the named words and gives up their ownership
   * - Inv
     - RSP InvAck
     - Drops its S copy of the line, or acks at once if it has none
   * - any but Inv
     - RSP NotOwner
     - Only when it owns none of the named words

A client whose ReqWB of the named words is outstanding still answers as their
owner, from its writeback copy (section 7). The home uses the keep_shared of
the last flit of a FwdData and ignores keep_shared in any other answer.

5 Address mapping
=================

The home slice of a line is found by folding the 46-bit link line address into
4 bits with XOR and reducing the result modulo NUM_SLICES through a constant
table.

    fold = XOR over i = 0 to 11 of {2'b00, laddr}[4i + 3 : 4i]

    home = fold mod NUM_SLICES

The function is shn_home_slice in shn_home.vh and is used by the slices, the
translation units and the testbench. The table has 16 entries, so for
NUM_SLICES that is not a power of two the slices receive unequal shares of the
folds (for NUM_SLICES = 3, slice 0 receives 6 of the 16).

Inside a slice the set index is laddr[SET_W-1:0] and the tag is
laddr[LADDR_W-1:SET_W]. The tag holds every line-address bit above the set
index, so two lines never alias. Because the fold covers every address bit,
each slice uses all of its sets.

For example, with LINE_BYTES = 64 the byte address 0x0000_1234_5678 has laddr
0x48D159, fold 0xC and home slice 4 of 8, with set 0x159 and tag 0x2468 when
NUM_SETS = 512.

6 Home behaviour
================

6.1 State
---------

The home keeps, for every way, a tag, a line state, a dirty bit and an owned
mask with one bit per word, and in the full build a sharer vector with one bit
per client. The line states are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - I
     - Not present
   * - V
     - Present, no sharers, no owned words
   * - S
     - Present, one or more sharers, no owned words (full build only)
   * - O
     - Present, one or more owned words, no sharers
   * - Fill pending
     - Allocated to a miss whose fill is not yet installed

The data field of an owned word holds the owner's client ID instead of data.
The owned mask and the sharer vector of a line are never both non-zero. The
dirty bit is set when data is written into the line (ReqWT, ReqWT+data, and
data returned by a revocation or forwarded ReqS) and by a ReqWB that names an
owned word (section 6.2). A line that is not dirty equals memory in every
unowned word. V copies held by clients are not tracked, and clients
self-invalidate them.

The block keeps the following properties, which the checkers assert.

* Each word has at most one owner.
* No client holds S on a line while another client owns a word of it.
* Every acknowledged write survives into memory or into the current owner,
  and every request completes within the bound of section 6.6.

6.2 Home actions
----------------

The home's action for each request is given below by line state and by the
state of the named words. Words are unowned, owned by the requester or owned
by another client. Three rules come first and apply to every request.

* A request whose line is fill pending, or whose line or named words are held
  by another tracker, parks and is issued again when the holders complete
  (section 6.5). A request that acts on the whole line (ReqS, a miss, a write
  to an S line that has other sharers, a write or ReqO that names an owned
  word of a line of which every word is owned) also parks on a hold of any
  word of the line. The footprint is recomputed at each replay from the line state
  then read.
* A request other than ReqWB that names a word owned by its requester is
  answered RspErr ERR_OWNED. No forward, revocation or Inv is sent for it and
  no state changes.
* A request whose tag lookup finds a parity error is answered RspErr
  ERR_TAG_PAR (section 8.2).

"In pipeline" means that the request completes in its one pass and takes no
hold. "Holds" names what it holds from its pass until its final commit pass.
Every forward and revocation is answered to the home, which then answers the
requester.

.. list-table::
   :header-rows: 1
   :widths: 12 20 50 18

   * - Request
     - Line and words
     - Action
     - Hold
   * - ReqV
     - I
     - Miss (6.3). RspV leaves from the fill beats as they arrive. The line
       is installed V, clean.
     - line
   * - ReqV
     - V, S, or O with no named word owned
     - Named words read. RspV. The sharer vector is unchanged.
     - in pipeline
   * - ReqV
     - O, named words owned by others
     - Forwarded ReqV to each owner for its named words. Owners keep
       ownership. RspV after every FwdData, from the array for unowned words
       and from the answers for owned words. The array is not written.
     - named words
   * - ReqS
     - I
     - Miss. Installed S with the requester as sharer. RspS after install.
     - line
   * - ReqS
     - V or S
     - Requester added to the sharers, line S. RspS.
     - in pipeline
   * - ReqS
     - O, every word of the line owned by one S-capable client X
     - Forwarded ReqS to X. Its FwdData is written to the array. Line S with
       the requester as sharer, and X too if keep_shared was set. RspS.
     - line
   * - ReqS
     - O, otherwise
     - RvkO to each owner for its words. FwdData written to the array, words
       unowned. Line S with the requester as sharer. RspS.
     - line
   * - ReqWT
     - I
     - Miss. After install the payload is merged and the line is V, dirty.
       RspWT.
     - line
   * - ReqWT
     - V, or S with no sharer but the requester
     - Payload merged, sharers cleared, line V, dirty. RspWT.
     - in pipeline
   * - ReqWT
     - S with other sharers
     - Inv to each sharer except the requester. The payload is merged,
       sharers cleared, line V, and the line is held. RspWT after every
       InvAck.
     - line
   * - ReqWT
     - O, no named word owned
     - Payload merged, line stays O. RspWT.
     - in pipeline
   * - ReqWT
     - O, named words owned by others
     - RvkO to each owner for its named words, or for every word it owns if
       it is a line-granular owner (6.4). Payload bytes merged over the
       revoked data, revoked words unowned, line V if no owned word remains.
       RspWT.
     - named words, or the line if every word is owned
   * - ReqO
     - I
     - Miss. Installed O with the requester as owner of the named words.
       RspO after install.
     - line
   * - ReqO
     - V, or S with no sharer but the requester
     - Requester recorded as owner, sharers cleared, line O. RspO.
     - in pipeline
   * - ReqO
     - S with other sharers
     - Inv to each sharer except the requester, then as above. RspO.
     - line
   * - ReqO
     - O, no named word owned
     - Requester recorded as owner. RspO.
     - in pipeline
   * - ReqO
     - O, named words owned by others
     - Forwarded ReqO to each owner for its named words. A line-granular
       owner that owns words the ReqO does not name gets RvkO for every word
       it owns instead, and its FwdData is written to the array (6.4). After
       every answer the requester is recorded as owner of the named words,
       and the other revoked words are unowned. RspO.
     - named words, or the line if every word is owned
   * - ReqO+data
     - any
     - As ReqO, with forwarded ReqO+data instead of forwarded ReqO.
       RspO+data carries the named words, read before the owner IDs are
       written, and for forwarded or revoked words the data of the FwdData.
     - as ReqO
   * - ReqWT+data
     - I
     - Miss. After install the atomic is performed, line V, dirty.
       RspWT+data.
     - line
   * - ReqWT+data
     - V, S or O as for ReqWT
     - As ReqWT, with the atomic performed where ReqWT merges. With an owned
       word the atomic is performed at the home on the revoked value.
     - as ReqWT
   * - ReqWB
     - I
     - Nothing written, no fill, the pulled payload dropped. RspWB.
     - in pipeline
   * - ReqWB
     - V, S, or O with no named word owned
     - Nothing written. RspWB.
     - in pipeline
   * - ReqWB
     - O, named words owned
     - The owned bits of the named owned words are cleared and the line is
       dirty. Each word whose owner is the requester is written with the
       payload. A word found owned by another client stays owned by it. Line
       V if no owned word remains. RspWB.
     - named owned words

A ReqWB sets dirty in its one pass, before the owner IDs of its words are
read, so an ordinary writeback completes without a second pass. A stale ReqWB
names words that other clients now own. It takes a commit pass, which sets the
owned bits of those words again. If it wrote no word, a clean line is left
dirty, which costs at most one memory write that was not needed.

A ReqWB that writes nothing can name words that were dropped with a way that
failed tag parity. It is answered as above and may also be logged
(section 8.7).

A requester that is a sharer and sends ReqO or ReqO+data for the whole line
(a MESI upgrade) becomes owner of every word, and the line leaves S. Section 7
states what a sharer must do before it sends any other write.

6.3 Misses, fills and evictions
-------------------------------

A request that finds its line in I misses, except ReqWB, which completes
without a fill. The miss chooses a victim way in the set, in this order: an
invalid way, then tree-PLRU among the ways that no tracker holds and that have
no owned words, then tree-PLRU among the ways that no tracker holds. A miss
that finds every way held parks until a hold in the set is released. A miss
whose victim is valid also needs a free victim buffer, and parks until one is
free. In its pass the miss writes the new tag in the fill-pending state into
the victim way, so the next miss to the set never picks the same way, and it
holds both the missing line and the victim line. Both holds last until the
miss completes, also after the victim data has moved to the victim buffer. A
victim write that still has no B response after that is found through the
write-pending table (section 6.5).

The victim is handled as listed below. Its data goes to a victim buffer and
never to the tracker's line buffer, which receives only the fill.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Victim
     - Action
   * - I
     - None
   * - V or S, clean
     - Dropped without a read. An S line first gets Inv to every sharer and
       waits for every InvAck.
   * - V or S, dirty
     - As above, then read from the array into the victim buffer and written
       to memory
   * - O
     - RvkO to each owner. The array data and the revoked words merge in the
       victim buffer, and the line is written to memory.

The fill read is issued the cycle after the miss pass, unless a write of the
same line is still outstanding (write-pending table, section 6.5), in which
case it waits for that write's response. An install pass writes the line into
the array and the tag, and completes the request as in section 6.2. Only a
ReqV is answered before the last fill beat, with one DAT flit per named chunk
as its beat arrives. Every other miss is answered after every beat of the fill
has arrived without an error. A poisoned beat (RUSER) installs its granules
poisoned, and a ReqV receives them with poison set.

A read error (RRESP not OKAY on any beat) is handled as follows. The beat that
failed and every later beat of the burst count as failed. A ReqV that waits
for the fill receives its chunks from failed beats with every poison bit set.
Any other request that waits for the fill is answered RspErr ERR_FILL. Nothing
is installed, and the way returns to I. The error is logged (section 8.5).
Requests parked on the line replay after it and miss again.

6.4 Forwards, revocations and Inv
---------------------------------

The home groups the named owned words by owner and sends one FWD per owner,
with the owner's words in its wmask. It sends Inv to sharers with wmask set to
every word of the line. The tracker counts the answers and merges FwdData
into its line buffer. After the last answer a commit pass writes the final
line state, and the hold is released after that pass. After any revocation the
home holds the current data of every word it revoked. A client can have
several FWDs for one line outstanding at once, from different trackers and
for disjoint words.

A client whose LINE_OWNERS bit is set is a line-granular owner, such as
shn_mesi_tu in front of a MESI L1, and every client attached through
shn_mesi_tu must have its bit set. The home never takes part of its words from
it. A ReqWT, ReqWT+data, ReqO or ReqO+data that names some but not all of the
words it owns in a line sends it RvkO for every word it owns there. Its
FwdData is written to the array, the words that the request does not name
become unowned, and the request is then served from the home as for any
revoked word. A request that names every word it owns is forwarded as usual,
and so is a ReqV, because the owner keeps ownership. The requester receives
exactly its named words in either case (section 4.6).

A line-granular owner requests ownership of whole lines only (rule 13 of
section 7), so it owns every word of a line or none. The home therefore
applies the rule above only to a line of which every word is owned, and such
a request holds the whole line until it commits. A line-granular owner found
owning only part of a line, which such clients never cause, is treated as
word-granular, except that in a line of which every word is owned it gives up
every word it owns, with RvkO, to a request that names some of them.
Forwarding the extra words to the requester instead was
rejected, because a forwarded ReqO moves no data (rule 9 of section 7) and the
requester would receive ownership it did not name. RvkO is the external
request by which the Spandex LLC takes ownership back (reference talk,
sections "Spandex LLC" and "External Request Interface").

A forwarded ReqS is sent only when every word of the line is owned by one
client whose S_CAPABLE bit is set, and it names every word. In every other
case of ReqS to an O line, a line partly owned by one client included,
the home revokes every owned word with RvkO before it grants S, as for a line
whose words are owned by two different accelerators.

6.5 Ordering and interactions
-----------------------------

The order of the operations on one word is the order in which they pass T3 in
the slice's tag pipeline. It is reported through the commit report
(section 12). A tracker holds the words it acts on from its pass until it
completes, and holds the whole line when it acts on the line (fill, eviction,
Inv fan-out, ReqS to an O line). A request that meets a hold parks, holds its
own words so that nothing younger overtakes it, and is issued again oldest
first when its holders are done. A request never waits for a parked request
that waits for it.

An atomic passes again after the commit pass of its revocation or the
install pass of its miss, and a clean of an O line after the commit pass of
its revocation. Both keep their hold from the first pass until they
complete, so such a replay does not wait for the requests parked on its
words, older ones included. If the replay parks again for a victim buffer,
the write-pending table or owner-engine or Inv room, its hold still stops
every other request on those words. The outcome wherever requests can meet
is listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - Same word, different clients
     - Serialized in T3 order. Which request comes first is free.
   * - Same word, same client
     - Performed in acceptance order
   * - Disjoint words of one line, no line hold
     - Concurrent. Neither waits for the other, so two accelerators taking
       ReqO on disjoint words of a line cause no revocation.
   * - Any word of a line held by a line hold
     - Parks until the holder completes
   * - Different slices
     - Independent. No order is kept between slices.
   * - Two misses to one set
     - Different victim ways. A miss with no unheld way parks.
   * - Victim choice and held ways
     - A held way is never chosen as a victim, whether its holder is waiting
       or parked
   * - Tracker pool
     - A general request is given a tracker only while more than one tracker
       is free. ReqWB may take the last one. A request without a tracker
       waits in its input buffer, which holds back its credit.
   * - Victim buffers
     - A miss with a valid victim and no free victim buffer parks. A buffer
       is free after its last W beat is accepted, or at once when dropped.
       Each freed buffer goes to the oldest parked miss that waits for one,
       and a pass issued meanwhile parks behind it.
   * - Write-pending table
     - A miss to a line whose write has not had its B response waits for it,
       so the fill reads the written data
   * - Miss to a line being evicted
     - Parks on the eviction's hold, then waits for the write-pending table,
       then fills
   * - Eviction and a ReqO in flight
     - If the eviction passes first, the ReqO parks, replays after it, misses
       and fills. If the ReqO passes first, its way is held and is not chosen.
       A client that meets an RvkO for words of its own pending ReqO holds it
       until the RspO arrives.
   * - ReqWB crossing RvkO or a forward
     - The client answers from its writeback copy. The ReqWB then finds the
       words not owned by it, writes nothing for them and gets RspWB.
   * - ReqWB and a regained word
     - Excluded by the client rule that a client names no word of an
       outstanding ReqWB until RspWB or RspErr arrives
   * - ReqWB refused after crossing a forward or RvkO
     - The words answered from the writeback copy are given up, and the
       others stay owned by the client (section 8.6)
   * - ReqS to a line owned by two accelerators
     - RvkO to every owner, then the line is granted in S
   * - ReqS to a line whose words are all owned by one S-capable client
     - Forwarded ReqS. The owner may keep S.
   * - ReqS to a line partly owned by one client
     - RvkO to the owner, then the line is granted in S
   * - ReqWT, ReqWT+data, ReqO or ReqO+data naming an owned word of a line
       of which every word is owned
     - The request holds the whole line, so it parks on a hold of any word
       of the line, and requests on other words park until it commits
   * - Atomic on a word owned elsewhere
     - RvkO to the owner, then the atomic at the home. The word is unowned
       afterwards.
   * - Replay of an atomic or a clean after its revocation commit or an
       atomic's install, and a request parked on its words
     - The replay acts first, whatever the age of the parked request, which
       replays after the atomic or clean completes.
   * - Inv and an outstanding ReqS
     - The client acks at once, uses the arriving data for that one access
       and does not install it
   * - Forward and a pending ReqO of the same words
     - The client holds the forward until the RspO or RspO+data arrives
   * - DataPulls to one client
     - The client sends the payloads in DataPull order
   * - Maintenance operation and a request on one line
     - Serialized in T3 order, which is free. The operation holds the whole
       line until its write has had its B response (section 10.5.3).
   * - Maintenance operation and a fill of its line
     - The operation parks and acts after the install pass
   * - Maintenance operation and an eviction of its line
     - The operation parks on the victim hold until the evicting miss
       completes, then waits for the write-pending table until the victim
       write has had its B response, and then finds the line absent
   * - Maintenance operation and victim choice
     - The way of a line operation is held and is not chosen as a victim
       until the operation completes
   * - ReqWB crossing a maintenance RvkO
     - As for any RvkO. The client answers from its writeback copy.

6.6 Completion bound
--------------------

A request is complete in the cycle the last flit of its final response is
presented. The constants and latencies of the bound are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 66 20

   * - Symbol
     - Meaning
     - Value
   * - T_HIT
     - Acceptance to the first response flit of a request that completes in
       its first pass with nothing to wait for
     - 16
   * - T_PASS
     - From the event that allows a pass (last answer, last fill beat, hold
       release) to the end of that pass's response, unloaded
     - 12
   * - T_PASS_L
     - The same under load. Every other tracker may have one pass queued
       ahead of it, passes of the same set are spaced by one cycle, and a
       running maintenance command may force its passes ahead of all others.
     - 12 + 2 x (NUM_TRACKERS + F_MNT)
   * - F_MNT
     - Forced maintenance cycles that can fall within one T_PASS_L wait.
       It is 0 while no maintenance command runs.
     - (2 x NUM_TRACKERS + MAINT_STARVE) / (MAINT_STARVE - 1), rounded down
   * - N
     - Network latency, from a flit presented at one end to its arrival at the
       other, credit stalls included
     - testbench
   * - C
     - Client answer time, from a client taking a FWD, Inv or DataPull to its
       first answer flit, time spent holding a forward included
     - testbench
   * - M
     - Memory read time, AR handshake to the last R beat
     - testbench
   * - W
     - Memory write time, AW handshake to the B response
     - testbench

The issue part of T_PASS_L rests on the readiness of a pass, which is
defined below. A maintenance pass is never counted as ready here.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Pass
     - Ready while
   * - Install or commit pass
     - Its tracker has reached the pass
   * - Replay
     - The hold, write-pending entry, victim way or room that it parked on
       has been given, and a DAT queue entry is free if the request is ReqV,
       ReqS, ReqO+data or ReqWT+data
   * - First request pass
     - Every older request of the same client on an overlapping word has
       issued, and a DAT queue entry is free as for a replay

Set spacing (rule S3 of the architecture) and a full data-unit queue
(dp_room low) do not change readiness. A wait begins in the cycle in which a
tracker becomes ready and ends when its pass issues or it stops being ready.

A tracker that issues while another tracker is ready and does not issue is
held from the next cycle until that tracker issues or stops being ready. A
held tracker does not issue, unless it issues a forced maintenance pass. One
wait therefore holds at most one pass of every other tracker. The ready
tracker whose wait began first is never held, so issue does not idle because
of this rule alone. It can idle in a cycle in which set spacing blocks every
ready tracker that is not held, and in every cycle in which dp_room is low. A
maintenance pass that is not held may issue in the first of these cycles.

Cycles with dp_room low are not counted in the wait. They last only while the
data unit drains commands it already holds, which it does without
backpressure. In every other cycle a ready pass loses at most two cycles to
each pass that issues ahead of it (a higher issue class, older in its own
class, or any pass while it is itself held) and to each forced maintenance
cycle, and at most one further cycle to the set spacing of a pass issued just
before its wait began. A wait therefore loses at most
2 x (NUM_TRACKERS - 1 + F_MNT) + 1 cycles, within the
2 x (NUM_TRACKERS + F_MNT) that T_PASS_L allows. Forced cycles are at least
MAINT_STARVE + 1 cycles apart (section 10.5.4), so a wait holds at most one
of them in every MAINT_STARVE + 1 cycles, the last part counted whole. F_MNT
is the largest count that fits into a wait of 2 x (NUM_TRACKERS + F_MNT)
cycles. With 48 trackers F_MNT is 7 and T_PASS_L is 122 cycles.

A pass that needs a DAT queue entry is not ready while none is free, and
every such span ends its wait. Entries are freed as DAT flits leave, which is
part of the network time N. A replay of ReqV, ReqS, ReqO+data or ReqWT+data
takes an entry as it issues and returns it at T3 if it parks again. Such a
replay can take the last entry ahead of the pass in each of its waits, as
often as it is woken. The delay is then bounded by the wait of that replay
for what it parked on, and not by T_PASS_L.

A request that meets no older request completes within

    B0 = T_HIT + p(2N + C) + a(2N + C + T_PASS) + m(M + T_PASS) + e(2N + C) + w W + x T_PASS

where p = 1 for a request with a payload, a = 1 when it waits for forward,
revocation or Inv answers, m = 1 for a miss, e = 1 when the miss's victim is
revoked or back-invalidated, w = 1 when the miss waits for the write-pending
table, and x = 1 for an atomic that waits for answers or for its fill, which
passes again after the commit or install pass (section 6.5). The largest
value, with every term 1, is

    B_MAX = T_HIT + 3(2N + C) + 3 T_PASS + M + W

Each older incomplete request on an overlapping word, or on any word of the
line when either request holds the line, adds at most B_MAX + T_PASS, so a
request with K such older requests completes within (K + 1)(B_MAX + T_PASS)
of acceptance. Waits for a tracker, a victim way or a victim buffer are waits
for other requests that complete within their own bounds. The testbench
watchdog therefore takes K as every request accepted earlier by the slice and
not yet complete and uses T_PASS_L in place of T_PASS, which covers every
wait.

A maintenance line operation counts as an older request on its line, with
the bound B_MNT of section 10.5.4 in place of B_MAX + T_PASS.

An atomic to a word of an S line waits for one Inv round trip (a = 1). When a
MESI client re-reads the word with ReqS between atomics, each atomic completes
within B0 with p = 1 and a = 1 of the one before.

A FWD or Inv to a client in phase B of a reset alone, or in that reset, waits
in the network until the client's link is up again (section 11). A request
that waits for its answer has that time added to N.

7 Client obligations
====================

The block is correct only with clients that keep the rules below. The
testbench models keep them, and the translation units keep them for their L1s.

.. list-table::
   :header-rows: 1
   :widths: 6 54 40

   * - No.
     - Rule
     - Reason
   * - 1
     - Before it sends ReqWT, ReqWT+data, or a ReqO or ReqO+data that names
       part of a line, a client drops its S copy of that line and does not
       install the data of an earlier outstanding ReqS of that line.
     - The home clears the sharer vector without sending Inv to the
       requester, so a kept copy would go stale unseen.
   * - 2
     - After it sends ReqWB, a client sends no other request naming any of
       its words until RspWB or RspErr arrives.
     - A delayed ReqWB would otherwise overwrite newer data after the client
       regained the words.
   * - 3
     - A client keeps the data of a ReqWB, with its poison bits, until RspWB
       or RspErr arrives and answers a forward or RvkO for those words from
       it.
     - The ReqWB may cross a forward or RvkO.
   * - 4
     - A client answers an RvkO or a forward for words it does not own with
       NotOwner.
     - Every FWD gets exactly one answer.
   * - 5
     - A client never holds an Inv. With a ReqS outstanding for the line it
       acks at once, uses the arriving data for that one access and does not
       install it, even when RspS arrives after the response of a later
       request of the client.
     - Holding an Inv deadlocks a parked upgrade, and installing would leave
       a stale S copy.
   * - 6
     - A client holds a forward or RvkO only when it names words whose
       ownership the client has requested, and only until that request's
       response arrives.
     - The home forwards only to a recorded owner, so that response is
       already on its way.
   * - 7
     - A client sends payloads in the order of the DataPulls it receives.
     - Keeps the client's payload path a plain queue.
   * - 8
     - A client never names a word that it owns in a request other than
       ReqWB.
     - Such a request is refused with ERR_OWNED.
   * - 9
     - A client uses ReqO only for words whose every byte it writes when RspO
       arrives, and uses ReqO+data otherwise.
     - ReqO moves no data, so the words have no defined value at the new
       owner until it writes them.
   * - 10
     - A client always sinks RSP and DAT and returns their credits without
       waiting for anything it sends.
     - Responses are always sinkable.
   * - 11
     - A client sets keep_shared only when it keeps the line in S, and it may
       keep the line only when the forwarded ReqS named every word of it and
       it still holds the whole line. A client that answers from its
       writeback copy keeps nothing.
     - A set flag makes it a sharer. A client that owned only part of the
       line may hold stale copies of the other words.
   * - 12
     - A client may drop an S copy silently, and still acks any Inv.
     - There is no request that gives up S.
   * - 13
     - A line-granular owner (LINE_OWNERS bit set) names every word of the
       line in each ReqO and ReqO+data it sends.
     - The home takes its words back whole only from a fully owned line
       (section 6.4).
   * - 14
     - A client that received a granule poisoned keeps the mark and sets
       poison for that granule in every Payload and FwdData flit that
       carries a word of it. It may clear the mark only after it has written
       every byte of the granule.
     - Otherwise the home stores the data as good, and memory later returns
       it as good.
   * - 15
     - A client whose ReqWB is answered RspErr still owns every word that it
       named and owned when it sent the ReqWB, except those it gave up since
       by answering a forwarded ReqO, ReqO+data or ReqS, or an RvkO, from its
       writeback copy. It keeps their data and poison and answers for them as
       their owner (section 8.6).
     - The home performed nothing, so its records still name the client as
       owner.

A client that breaks rule 1, 2, 3, 9, 11 or 15 can corrupt its own view of
memory, and the home cannot see it. Breaking rule 14 turns bad data into good
data for every later reader. Breaking rule 4, 5, 6 or 10 can deadlock the
block. A client that breaks rule 13 can be asked for part of its words.

8 Errors
========

8.1 Ingress checks
------------------

A request is checked when it leaves its input buffer. The first failing check,
in the order below, decides its RspErr. A refused request takes no tracker,
gets no DataPull, is not reported at T3 and changes no state. The RspErr
carries the request's src in client, its txn and wmask, the slice, and trk 0.

.. list-table::
   :header-rows: 1
   :widths: 6 56 22 16

   * - Order
     - Check
     - Code
     - Value
   * - 1
     - op is 7
     - ERR_OPCODE
     - 6
   * - 2
     - src is NUM_CLIENTS or more
     - ERR_SRC
     - 8
   * - 3
     - laddr has a non-zero bit at or above LADDR_W
     - ERR_ADDR
     - 11
   * - 4
     - shn_home_slice(laddr) is not this slice
     - ERR_SLICE
     - 9
   * - 5
     - wmask (all 32 bits) is zero
     - ERR_ZERO_MASK
     - 1
   * - 6
     - wmask has a bit set at or above WORDS
     - ERR_MASK_RANGE
     - 12
   * - 7
     - gran is line and wmask is not every word of the line
     - ERR_GRAN_MASK
     - 2
   * - 8
     - ReqS and SHARERS_EN = 0
     - ERR_REQS_OFF
     - 4
   * - 9
     - ReqS with gran word
     - ERR_REQS_WORD
     - 3
   * - 10
     - ReqWT+data with amo 7
     - ERR_AMO_OP
     - 7
   * - 11
     - ReqWT+data whose wmask is not one word (amosz 0) or an aligned word
       pair (amosz 1)
     - ERR_AMO_MASK
     - 5

Each refused request pulses the slice's CNT_REJ counter.

8.2 Errors after acceptance
---------------------------

The errors found after a request has a tracker are listed below. These
requests have had their payload pulled.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - Code
     - Value
     - Case
   * - ERR_OWNED
     - 10
     - A request other than ReqWB names a word owned by its requester. Found
       when the owner IDs are read, before any forward is sent. Reported at
       T3, no state change.
   * - ERR_FILL
     - 13
     - The fill of a miss other than ReqV had a read error (section 6.3)
   * - ERR_TAG_PAR
     - 14
     - The tag lookup read a parity error in any way of the set
   * - ERR_PROTOCOL
     - 15
     - Not sent by this version

A tag parity error is handled as follows. The request is answered RspErr
ERR_TAG_PAR, takes no hold, writes nothing and is not reported at T3. The
erroring way is not treated as invalid, because dropping it could lose owned
words or dirty data or create a second copy of a line. The set stays in error,
and every later request to it is refused the same way, until reset or until a
maintenance invalidate by set and way, or of all, rewrites the erroring way
invalid (section 10.5.2). Only
request passes check parity. Commit and install passes of trackers already in
flight in the set ignore it and rewrite their own way with good parity. Each
refused request is counted in TPAR_CNT, captured in TPAR_INFO (the lowest
erroring way) if that is empty, and sets IRQ_TAG_PAR. Owned words and dirty
data dropped by the rewrite are logged as in section 8.7.

8.3 Unexpected client answers
-----------------------------

The home forwards only to recorded owners, so with clients that keep section 7
a NotOwner never reaches it. The answers that the home does not expect are
handled as listed below. The flit is always consumed and its credit returned.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Answer
     - Handling
   * - NotOwner to a forward or RvkO
     - The words of its wmask are taken as given up with no data, and their
       granules are poisoned. Logged in PROTO_INFO (client and tracker, lost
       writeback clear) if that is empty, and sets IRQ_PROTO_ERR. For a
       request on its own line the words become unowned (or owned by the
       requester of a ReqO or ReqO+data), and the request completes with
       poison in any data it returns. For the RvkO of an eviction the
       victim's words become unowned and are poisoned only in the victim
       buffer and on the memory write (WUSER). The miss that evicts gets the
       ownership, line state and response that it would get if every answer
       of the eviction had carried data, with no poison from the victim.
   * - RSP or DAT whose trk names a tracker that waits for no answer or
       payload
     - Dropped, logged as above
   * - Answer of the wrong kind for its FWD (section 4.9), or FwdData that
       lacks a named word
     - Counted as the answer. Ownership and sharers change as for the
       expected answer, and nothing is logged. A named word of a FWD that
       section 4.9 answers with FwdData is lost when the answer does not
       carry it, unless the request needs no data for it (a named word of a
       ReqO, or a word that a ReqWT writes in every byte). The granule of a
       lost word is returned poisoned in the response, and is stored
       poisoned (section 8.4) by the commit pass that writes data into the
       granule or by the eviction that writes the line back. After a
       forwarded ReqV the owner keeps the word, so only the response is
       poisoned. A lost word reads as zeros under the poison (section 8.4).
       A FwdData that answers an Inv is its InvAck, and its data, poison and
       keep_shared are ignored.

An owned word whose owner ID votes for no client is handled as answered with
NotOwner, although no client is asked (section 8.4).

8.4 ECC and poison
------------------

Every 64-bit granule of the data array is protected by SECDED(72,64). A
corrected error is used corrected, counted in ECC_CE_CNT, captured in the
ECC_CE registers if they are empty, and sets IRQ_ECC_CE. The array is not
rewritten by a read. An uncorrectable error returns its granule with poison
set, is counted in ECC_UE_CNT, captured in the ECC_UE registers if they are
empty, and sets IRQ_ECC_UE. Counts are per data-array operation, and the
capture names the first erroring granule of the operation. A read checks the
granules of its named words, every granule for ReqS and for a line written
back, and a write or atomic checks every granule of each 32-byte chunk that it
changes, except the granules that it writes whole.

A poisoned granule is stored with its check bits XORed with 0x7F
(ECC_POISON_MASK), so it reads back as uncorrectable with syndrome 0x7F and
stays poisoned after any further single-bit upset. A read of stored poison is
counted and captured like any other uncorrectable error. Poison is stored by
an uncorrectable granule that is only partly written, by a poisoned payload or
FwdData granule, by a fill beat with RUSER set, by a NotOwner answer and by a
word lost from an owner's answer (section 8.3). A word given up by NotOwner or
lost from an answer holds zeros under the poison, in the response and in the
array, apart from the bytes that the request itself writes. It never carries
data of another line.

A write that covers every byte of a granule with good data clears its poison.
This also holds for poison that an owner's answer or a NotOwner brought to
the same request, so a ReqWT whose payload covers a revoked granule in every
byte, without poison, stores it unpoisoned, while one that it covers in part
stays poisoned. A ReqO or ReqO+data writes owner IDs into its named words,
which covers a granule when both of its words are named. The poison of an
owner's answer is therefore stored in a granule of which the request names
one word and not in a granule that it names whole, and RspO+data returns it
in both cases. An atomic never clears poison (section 4.8).

An owner-ID word holds its owner's ID five times and is read by majority vote,
so a double error in its granule never loses the owner. The error is still
counted and captured.

More upsets than that can make the vote give an ID of NUM_CLIENTS or more,
which names no client. The home sends no forward or RvkO for such a word, and a
request, eviction or maintenance operation that would send one handles the word
as if NotOwner had been answered for it (section 8.3). The word is given up
with no data and its granule is poisoned. For a request on the word's line it
becomes unowned (or owned by the requester of a ReqO or ReqO+data), and the
request completes with poison in any data it returns. For an eviction it
becomes unowned and is poisoned only in the victim buffer and on WUSER, and the
miss that evicts completes as if the word had been answered with data, so its
line and response carry no poison from the victim. A maintenance operation
leaves the granule poisoned in the array if the line stays, and on WUSER if it
writes the line to memory. PROTO_INFO captures the voted ID in client and the
tracker of the request in tracker, with lost writeback clear, if it is empty,
and IRQ_PROTO_ERR is set. Such words are logged once for each request and line,
and when their log and an unexpected answer reach an empty PROTO_INFO in the
same cycle, their log is captured. Owned words with such an ID that a ReqO or
write does not name keep it, as the words of any owner that is not
line-granular do.

A dirty or revoked victim with an uncorrectable granule is written to memory
with that granule's WUSER bit set. The memory returns it on RUSER, so a later
fill brings the poison back. A clean victim is dropped unread, and memory
keeps its good copy.

A client that reads a poisoned granule receives it with its poison bit set in
the DAT flit (RspV, RspS, RspO+data or RspWT+data). A client that owns or
writes back such a granule returns the mark with it under rule 14 of
section 7, and the translation units do this for their L1s (section 2.2).
Poison therefore follows a granule through every owner and back to memory
until every byte of it is written with good data.

8.5 AXI errors
--------------

A read error is handled as in section 6.3. It is captured in the AXI_ERR
registers if they are empty, with write = 0 and the response of the first
failing beat, and sets IRQ_AXI_RD_ERR. A write error (BRESP not OKAY) is
captured with write = 1 and sets IRQ_AXI_WR_ERR. The write is not retried. Its
write-pending entry is released, and what memory holds for the line is then
whatever the memory controller kept.

8.6 Refused writebacks
----------------------

The home answers a ReqWB with RspErr only in the cases listed below. Every
other ReqWB is answered RspWB, and a ReqWB that has passed T3 without a tag
parity error is never refused.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Case
     - Codes and timing
   * - An ingress check of section 8.1 fails
     - ERR_SRC, ERR_ADDR, ERR_SLICE, ERR_ZERO_MASK, ERR_MASK_RANGE or
       ERR_GRAN_MASK. No DataPull is sent and no payload is taken.
   * - The tag lookup of a pass finds a parity error in the set
     - ERR_TAG_PAR (section 8.2), after the payload has been pulled. A
       ReqWB that parked and replays can meet it at the replay.

A refused ReqWB performs nothing. No owned bit is cleared, no word is
written, the line state and dirty bit are unchanged and a pulled payload is
dropped. It is not reported at T3. Every named word keeps the owner that the
home recorded for it, and the home sends no RvkO because of the refusal. A
word still recorded as owned by the requester stays owned by it until a later
forward, revocation or ReqWB moves it, as for any owned word.

The requester therefore keeps ownership under rule 15 of section 7. What each
kind of client does with an RspErr to its ReqWB is listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Client
     - Action
   * - Accelerator
     - Keeps as owned, with their data and poison, the named words it owned
       when it sent the ReqWB and has not given up since by answering a
       forward or RvkO from its writeback copy. It may send a ReqWB for them
       again. Words it gave up are dropped.
   * - MESI translation unit
     - Frees the writeback buffer and answers the PutM with l1_rsp_err set
       and the written-back line and marks (section 2.2). l1_rsp_install is
       1 when no forwarded ReqO, ReqO+data or ReqS and no RvkO was answered
       from the writeback copy, and the L1 then installs the line in M
       again. Otherwise it is 0 and the L1 keeps nothing.
   * - GPU translation unit
     - Not applicable, because the unit sends no ReqWB

A forwarded ReqV answered from the writeback copy leaves the words owned, so
it does not count as giving them up. While a set has a tag parity error,
every ReqWB to it is refused again and the client keeps ownership. The set
stays in error until maintenance rewrites the erroring way (section 10.5.2).

8.7 Lost ownership
------------------

A way that fails tag parity can hold owned words and dirty data. The
invalidate that rewrites it (section 10.5.2) cannot revoke or write back its
line, because the line address is not known, so those words and that data
are dropped. The home logs what it dropped, so that software can tell the
former owners.

A drop is logged when an invalidate by set and way, or of all, rewrites a
named way that fails parity and the entry as read has a non-zero owned mask
or its dirty bit set. The pass that rewrites the way then also reads every
word of the way from the data array. The read is ordered before every later
write of the way, so it returns what the way held. The owner ID of each word
of the owned mask is taken by the majority vote of section 8.4. The read is
counted and captured for ECC as in section 8.4, and its captured line address
holds the set in its set-index bits and zero in every tag bit. The drop is
logged as listed below, before MAINT_STATUS done is set for the command.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Effect
   * - LOST_CNT
     - Counts the drop
   * - LOST_INFO, LOST_WORDS, LOST_OWNERS
     - Capture the drop if LOST_INFO is empty (section 10.2)
   * - IRQ_STATUS
     - IRQ_OWN_LOST set

The captured fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Value
   * - LOST_INFO set and way
     - The set and way that were rewritten
   * - LOST_INFO dirty
     - The dirty bit of the entry as read
   * - LOST_WORDS
     - The owned mask of the entry as read, bit w for word w
   * - LOST_OWNERS
     - Bit c set when the owner ID of at least one word of LOST_WORDS is c.
       An ID of NUM_CLIENTS or more sets no bit.

The entry fails parity, so some field of it reads wrong. A flipped owned bit
adds a word to LOST_WORDS or leaves one out. The data of an added word is
read as an owner ID, and LOST_OWNERS can then name a client that owned no
word of the line. A flipped dirty bit misreports dirty. A flipped tag or
state bit does not change the log.

The home sends no forward, RvkO or Inv for dropped words, so no forward
answer can follow from a drop. An answer to a FWD that a tracker sent before
the drop is taken by that tracker (section 6.4) or handled as in section 8.3.
A former owner can still send a ReqWB for the words. It is handled as in
section 6.2 by what it finds. While the words are unowned, it finds its line
I or its named words unowned, so it is answered RspWB, nothing is written and
its payload is dropped.

Such a ReqWB is logged as a writeback of lost words when all of the following
hold.

* Its reporting pass (section 12) completes it with nothing written, which
  is the case when the pass finds its line I or finds none of its named
  words owned.
* In the cycle of its commit report, LOST_INFO of its slice has valid set,
  laddr[SET_W-1:0] equals the LOST_INFO set, bit src of LOST_OWNERS is set,
  and wmask AND LOST_WORDS is non-zero.

A writeback of lost words is captured in PROTO_INFO if that is empty, with
its src in client, its tracker in tracker and lost writeback set, and it sets
IRQ_PROTO_ERR. Its RspWB and its commit report are those of any ReqWB that
writes nothing. A ReqWB that finds any named word owned, by itself or by
another client, is not logged, and neither is a ReqWB refused with
ERR_TAG_PAR. When an unexpected answer (section 8.3) and a writeback of lost
words of one slice reach an empty PROTO_INFO in the same cycle, the
unexpected answer is captured, with lost writeback clear.

A ReqWB that writes nothing is also the normal outcome of a ReqWB that
crossed the RvkO of an eviction (section 6.5), and it is not logged unless it
matches the log as above. Because the address of a dropped line is lost, the
match uses only the slice, set, client and words, so while LOST_INFO is
valid a normal race of a named client on those words of any line of that set
is logged as well.

9 AXI4 master
=============

Each slice has one AXI4 master with 256-bit data. Its use of the protocol is
listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Item
     - Use
   * - Reads
     - One INCR burst per fill, araddr the line byte address, arlen CHUNKS - 1,
       arsize 5 (32 bytes). arid is the tracker index. At most one read per
       tracker is outstanding, so read data of different IDs may return
       interleaved and out of order. Beat k carries chunk k.
   * - Writes
     - One INCR burst per victim write, awaddr the line byte address, awlen
       CHUNKS - 1, awsize 5. awid is the victim buffer index. wstrb is all
       ones. wuser bit g marks granule g of the beat poisoned. W beats follow
       AW order, as AXI4 requires. Once the first beat of a burst is valid,
       wvalid stays high until the last beat is accepted.
   * - Responses
     - rready and bready may be low. Any RRESP or BRESP other than OKAY is an
       error (section 8.5).
   * - Ordering
     - The slice never has two accesses to one line outstanding together,
       so the memory needs no ordering across IDs.
   * - Signals not present
     - Lock, cache, protection, QoS and region signals are not driven and the
       memory must take their default values.

10 Registers
============

10.1 APB port
-------------

The register block is an APB4 slave with a 12-bit byte address. Registers are
32 bits and word aligned, and an address with apb_paddr[1:0] non-zero is not
in the map. PREADY is low while
the block is in reset and until every slice has finished its tag walk, and
after that every transfer completes in its access phase with no wait state. A
transfer to an address not in the map completes with PSLVERR and read data
zero. A write to a read-only register is ignored without error. PSTRB is
honoured for read-write fields. Any write to a counter clears it whatever its
data and strobes. PPROT is ignored.

10.2 Register map
-----------------

The global registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 22 36

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x5348_4E4C
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0001
     - Register map version
   * - 0x008
     - CFG0
     - RO
     - from parameters
     - Table below
   * - 0x00C
     - CFG1
     - RO
     - from parameters
     - Table below
   * - 0x010
     - STATUS
     - RO
     - see fields
     - Table below
   * - 0x014
     - S_CAPABLE
     - RW
     - S_CAPABLE_RESET
     - Bit c allows client c to keep S after a forwarded ReqS. Bits at and above
       NUM_CLIENTS read zero.
   * - 0x018
     - IRQ_STATUS
     - RW1C
     - 0
     - Event bits, table in 10.4
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - Enable per IRQ_STATUS bit
   * - 0x020
     - CFG2
     - RO
     - from parameters
     - Table below
   * - 0x040
     - MAINT_CMD
     - RW
     - 0
     - Maintenance command (10.5)
   * - 0x044
     - MAINT_ADDR_LO
     - RW
     - 0
     - Maintenance address bits [31:0]
   * - 0x048
     - MAINT_ADDR_HI
     - RW
     - 0
     - Maintenance address bits [PADDR_WIDTH-1:32] in [PADDR_WIDTH-33:0]
   * - 0x04C
     - MAINT_SETWAY
     - RW
     - 0
     - [15:0] set, [19:16] way
   * - 0x050
     - MAINT_STATUS
     - RO
     - 0
     - [0] busy, [1] done, [2] error, [3] refused (10.5)

The fields of the configuration and status registers are listed below. The
values are those of the full-size configuration, for which CFG0 reads
0x2040_1008, CFG1 reads 0x3001_3009 and CFG2 reads 0x0000_0008.

.. list-table::
   :header-rows: 1
   :widths: 16 14 20 50

   * - Register
     - Bits
     - Field
     - Value
   * - CFG0
     - [4:0]
     - NUM_SLICES
     - 8
   * - CFG0
     - [12:8]
     - NUM_WAYS
     - 16
   * - CFG0
     - [23:16]
     - LINE_BYTES
     - 64
   * - CFG0
     - [29:24]
     - NUM_CLIENTS
     - 32
   * - CFG1
     - [4:0]
     - SET_W
     - 9
   * - CFG1
     - [14:8]
     - NUM_TRACKERS
     - 48
   * - CFG1
     - [16]
     - SHARERS_EN
     - 1
   * - CFG1
     - [29:24]
     - PADDR_WIDTH
     - 48
   * - CFG2
     - [4:0]
     - NUM_VBUFS
     - 8
   * - STATUS
     - [0]
     - init done
     - 1 when every slice has finished its tag walk, so it always reads 1
       once PREADY is given
   * - STATUS
     - [1]
     - maintenance busy
     - Same value as MAINT_STATUS[0]

Unlisted bits read zero. Each slice s has the registers below at
0x400 + 0x80 x s, for s below NUM_SLICES. Offsets at and above
0x400 + 0x80 x NUM_SLICES, and offsets in a slice window that are not listed,
are not in the map.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 8 50

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x00
     - CNT_HIT
     - RC
     - 0
     - Reported requests that found their line V, S or O
   * - 0x04
     - CNT_MISS
     - RC
     - 0
     - Reported requests that found their line I
   * - 0x08
     - CNT_RVK
     - RC
     - 0
     - RvkO messages sent
   * - 0x0C
     - CNT_INV
     - RC
     - 0
     - Inv messages sent
   * - 0x10
     - CNT_FWD
     - RC
     - 0
     - Forwarded ReqV, ReqO, ReqO+data and ReqS messages sent
   * - 0x14
     - CNT_REJ
     - RC
     - 0
     - Requests refused at ingress (section 8.1)
   * - 0x20
     - ECC_CE_CNT
     - RC
     - 0
     - Data-array operations with a corrected error
   * - 0x24
     - ECC_UE_CNT
     - RC
     - 0
     - Data-array operations with an uncorrectable granule
   * - 0x28
     - ECC_CE_ADDR_LO
     - RO
     - 0
     - Captured line byte address [31:0]
   * - 0x2C
     - ECC_CE_ADDR_HI
     - RO
     - 0
     - Captured line byte address [PADDR_WIDTH-1:32]
   * - 0x30
     - ECC_CE_INFO
     - RW
     - 0
     - [31] valid, [15:8] syndrome, [4:0] granule
   * - 0x34
     - ECC_UE_ADDR_LO
     - RO
     - 0
     - As ECC_CE_ADDR_LO
   * - 0x38
     - ECC_UE_ADDR_HI
     - RO
     - 0
     - As ECC_CE_ADDR_HI
   * - 0x3C
     - ECC_UE_INFO
     - RW
     - 0
     - [31] valid, [15:8] syndrome, [4:0] granule
   * - 0x40
     - TPAR_INFO
     - RW
     - 0
     - [31] valid, [19:16] way, [15:0] set
   * - 0x44
     - TPAR_CNT
     - RC
     - 0
     - Tag parity errors
   * - 0x48
     - AXI_ERR_ADDR_LO
     - RO
     - 0
     - Captured line byte address [31:0]
   * - 0x4C
     - AXI_ERR_ADDR_HI
     - RO
     - 0
     - Captured line byte address [PADDR_WIDTH-1:32]
   * - 0x50
     - AXI_ERR_INFO
     - RW
     - 0
     - [31] valid, [2:1] response, [0] write
   * - 0x54
     - PROTO_INFO
     - RW
     - 0
     - [31] valid, [16] lost writeback, [13:8] tracker, [4:0] client
   * - 0x58
     - LOST_INFO
     - RW
     - 0
     - [31] valid, [30] dirty, [19:16] way, [15:0] set (section 8.7)
   * - 0x5C
     - LOST_WORDS
     - RO
     - 0
     - Owned mask of the dropped way as read. Bits at and above WORDS read
       zero.
   * - 0x60
     - LOST_OWNERS
     - RO
     - 0
     - Clients named by the owner IDs of LOST_WORDS. Bits at and above
       NUM_CLIENTS read zero.
   * - 0x64
     - LOST_CNT
     - RC
     - 0
     - Ways dropped with owned words or dirty data

Counters (RC) are 32 bits, reset to zero, stop at 0xFFFF_FFFF and are cleared
by any write. An event in the cycle of the clearing write is counted, so the
counter then reads 1. CNT_HIT plus CNT_MISS equals the number of commit
reports of the slice. A capture register set holds the first event after its
INFO register was last written. Any write to the INFO register clears valid and
arms the capture again, and an event in the cycle of that write is captured.
The other fields of an INFO register and its companion registers (ADDR,
LOST_WORDS and LOST_OWNERS) are meaningful only while valid is set. The
companion registers are read-only.

10.3 Software header
--------------------

The C header sw/shn_llc_regs.h carries the offsets, fields and reset values of
this section under the same names with the prefix ``SHN_LLC_``.

10.4 Interrupt
--------------

The IRQ_STATUS bits are listed below. A bit is set by its event in any slice
and cleared by writing one to it, and an event in the cycle of the clearing
write leaves the bit set. irq is driven from a register, so it is high in
each cycle that follows a cycle in which any bit of IRQ_STATUS AND
IRQ_ENABLE is set.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Name
     - Set by
   * - 0
     - IRQ_ECC_CE
     - A corrected data error
   * - 1
     - IRQ_ECC_UE
     - An uncorrectable data error, stored poison included
   * - 2
     - IRQ_TAG_PAR
     - A tag parity error
   * - 3
     - IRQ_AXI_RD_ERR
     - A read response other than OKAY
   * - 4
     - IRQ_AXI_WR_ERR
     - A write response other than OKAY
   * - 5
     - IRQ_PROTO_ERR
     - An unexpected client answer (section 8.3)
   * - 6
     - IRQ_MAINT_DONE
     - A maintenance command finished, with or without error (10.5). A
       refused go write does not set it.
   * - 7
     - IRQ_OWN_LOST
     - A way that failed tag parity was dropped with owned words or dirty
       data (section 8.7)

System software is expected to handle IRQ_OWN_LOST as follows.

1. Write one to IRQ_OWN_LOST to clear it.
2. For each slice whose LOST_INFO has valid set, read LOST_INFO, LOST_WORDS,
   LOST_OWNERS and LOST_CNT, and write LOST_CNT to clear it.
3. Tell the driver of each client named in LOST_OWNERS that, in every line
   whose home is that slice and whose set is the LOST_INFO set, the words of
   LOST_WORDS that the client owns are no longer owned at the home. Their
   data must be treated as lost, and a later ReqWB of them is dropped. The
   driver should have the client discard those words or stop using them.
4. If dirty is set, treat the unowned words of the lines of that slice and
   set as possibly stale in memory, because written data that no client held
   may have been dropped.
5. Write LOST_INFO to arm the capture again.

A LOST_CNT above 1 in step 2 means that drops after the captured one were
not captured, and their sets and owners are not known. A writeback of lost
words (section 8.7) sets IRQ_PROTO_ERR, and PROTO_INFO then names the client
whose ReqWB was dropped.

10.5 Maintenance
----------------

A maintenance command cleans or invalidates lines of the cache. It is started
by a write to MAINT_CMD with go set, and MAINT_STATUS reports its progress.
One command runs at a time. The fields of MAINT_CMD are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Values
   * - [1:0]
     - action
     - 1 clean, 2 invalidate, 0 and 3 reserved
   * - [3:2]
     - scope
     - 0 address (MAINT_ADDR), 1 set and way (MAINT_SETWAY), 2 all, 3 reserved
   * - [31]
     - go
     - Write 1 to start a command. Reads zero.

The scope selects the lines as follows.
MAINT_ADDR and MAINT_SETWAY are sampled by the write that starts the command
and may be changed while it runs.

* Address. The line that holds byte address MAINT_ADDR, with the bits below
  LINE_SHIFT ignored. Only the home slice of the address (section 5) runs the
  command.
* Set and way. Set MAINT_SETWAY[SET_W-1:0] and way
  MAINT_SETWAY[16+WAY_W-1:16] in every slice. The other bits are ignored.
* All. Every set and way of every slice.

The command is done when every slice that runs it is done. A slice is done
when every line of its share has been handled and every AXI write of the
command has had its B response.

10.5.1 Effect on a line
~~~~~~~~~~~~~~~~~~~~~~~

A command acts on each selected line in the state it finds at the line's own
tag-pipeline pass. The actions are listed below. A line that is fill pending
is handled after its install pass, in the state the install leaves. A way that
is invalid needs nothing. An address that is not present needs no action, but
the operation is done only after any write of the line that has not had its B
response (section 10.5.3).

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Line
     - Clean
     - Invalidate
   * - V or S, clean
     - Nothing. Sharers keep S.
     - Inv to every sharer, line dropped to I. No write.
   * - V or S, dirty
     - Line written to memory, then clean. State and sharers unchanged.
     - Inv to every sharer, line written to memory and dropped to I.
   * - O
     - RvkO to each owner for its words. The answers are written into the
       array, every word becomes unowned, and the line is written to memory
       and left V, clean.
     - RvkO to each owner for its words. The array data and the answers
       merge in a victim buffer, and the line is written to memory and
       dropped to I.

The Inv acks and RvkO answers are counted and merged exactly as for an
eviction (sections 6.3 and 6.4). A NotOwner answer, or an owned word that no
answer carries, leaves that word poisoned. A granule that reads as
uncorrectable, stored poison included, is logged with address capture as in
section 8.4 and written to memory with its WUSER bit set. No write that a
client has had acknowledged, or that an owner holds, is lost. The accelerator
build has no sharers, so invalidate there only revokes, writes back and drops.

Each RvkO and Inv sent by a command counts in CNT_RVK and CNT_INV of its slice.
Maintenance passes are not reported on the commit report and count in neither
CNT_HIT nor CNT_MISS.

10.5.2 Status, refusal and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The MAINT_STATUS bits are listed below. All reset to zero.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Bit
     - Name
     - Meaning
   * - 0
     - busy
     - Set by an accepted go write. Cleared when the command is done.
       STATUS[1] reads the same value.
   * - 1
     - done
     - Cleared by an accepted go write. Set in the cycle busy clears.
   * - 2
     - error
     - Cleared by an accepted go write. Set while busy by an AXI write of
       the command whose BRESP is not OKAY, by an uncorrectable granule
       (stored poison included) in an array read of the command, or by a
       tag parity error in a set the command visits. The command still
       runs to its end.
   * - 3
     - refused
     - Set by a refused go write. Cleared by the next accepted go write.

A go write is accepted when busy is clear and the action and scope are not
reserved. A go write that is not accepted is refused. A refused write changes
nothing but the refused bit, so a running command and the MAINT_CMD fields it
was started with are kept. While busy is set, a write to MAINT_CMD without go
is ignored as well. While busy is clear, a write without go updates the
action and scope fields and starts nothing.

A line operation that finds a tag parity error in its set leaves the set as it
is, with one exception. An invalidate by set and way, or of all, whose named
way itself fails parity rewrites that way invalid with good parity and drops
what it held, so software can clear a set that refuses every request. Owned
words and dirty data that it drops are read and logged as in section 8.7, and
the line operation completes only after that read has returned. A clean never
rewrites such a way. Each parity error found is logged as in section 8.2.

Busy reads 1 from the APB transfer after the accepted go write. IRQ_MAINT_DONE
is set in the cycle done is set, whether error is set or not.

A reset during a command abandons it. MAINT_STATUS and STATUS[1] return to
zero, IRQ_MAINT_DONE is not set, and the command is not resumed. The lines
that the command had not yet reached are lost with the rest of the cache
contents (section 11), and a write the reset cut leaves its line undefined in
memory.

10.5.3 Ordering
~~~~~~~~~~~~~~~

Within a slice each line operation is a tracker request whose footprint is the
whole line. It parks behind any hold on the line like any request, the victim
hold of a miss that evicts the line included. It also parks while the
write-pending table has an entry for the line, whether the line is present or
not, and passes again after that write's B response. An address that is not
present is therefore done only when its eviction write is in memory. The
operation holds the whole line from its acting pass until every Inv ack and
revocation answer it waits for has arrived and its AXI write, if any, has had
its B response. The hold stays in force while the operation waits for a victim
buffer, a write-pending entry or forwarding room after its acting pass. The
replay of a clean after its revocation commit does not wait for the requests
parked on the line (section 6.5). Its way is never chosen as a victim while it
holds. Requests that meet its hold park. The order between a line operation
and a request to the line is their T3 order and is free. A request that passes
after an invalidate finds the line I and misses, and its fill waits for the
write-pending table, so it reads the written data. A write that passes after a
clean can make the line dirty again.

A write acknowledged before the go write is therefore in memory when done is
set, for every line that the command covers, a line evicted before the
operation's pass included. An all command covers every line present when the
go write completes, except a line evicted before the walk reaches its way,
which its eviction has written back. A line installed while the walk runs may
or may not be covered.

10.5.4 Bounds
~~~~~~~~~~~~~

The constants of the sequencer are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Symbol
     - Meaning
     - Value
   * - MAINT_INFLIGHT
     - Line operations of one slice in trackers at once
     - 2 if NUM_TRACKERS < 16, else 4
   * - MAINT_STARVE
     - Cycles an eligible maintenance pass waits before it issues ahead of
       other passes
     - 16

Maintenance passes have the lowest issue priority, below new requests. A
maintenance pass therefore issues only in a cycle in which no other pass is
eligible, except that after MAINT_STARVE consecutive cycles in which one was
eligible and none issued, one maintenance pass issues ahead of every other.
A command takes at most one issue slot in MAINT_STARVE + 1 while other passes
are eligible, and any number of slots that no other pass wants.

A request is delayed by a command in three ways only: by at most one issue
slot in each MAINT_STARVE + 1 cycles, by the set spacing of rule S3 after a
maintenance pass to its set, and by a line operation's hold on its line,
which counts as one older request in the bound of section 6.6 with the
operation's own bound below in place of B_MAX + T_PASS.

A line operation is given a tracker ahead of any waiting general request,
under the same rule that keeps the last free tracker for ReqWB. Under a full
stream of general requests it is therefore allocated within 2 cycles of the
first completion of a tracker that no ReqWB takes. Each tracker completes
within its bound of section 6.6.

After allocation a line operation completes within

    B_MNT = B_MAX + 3(T_PASS_L + MAINT_STARVE + 1)

plus B_MNT for each older incomplete request on the line, counted as in
section 6.6. The three extra passes cover the set-and-way lookup, the replay
after a clean's revocation and the writeback pass.

A slice runs its line operations MAINT_INFLIGHT at a time, so an all command
completes within (NUM_SETS x NUM_WAYS / MAINT_INFLIGHT + 1) times the
allocation wait plus B_MNT. With no other traffic, and lines that need no
revocation, Inv or write, a walk visits at least one way every 4 cycles per
slice on average when MAINT_INFLIGHT is 4, and every 8 cycles when it is 2.

11 Reset and initialization
===========================

rst_n is asserted asynchronously and released through a two-stage
synchronizer. It is the only reset domain of the block, and it resets every
slice, the register block and every AXI4 master together. In reset
lnk_rdy_o is low and no credit leaves, every AXI valid and ready output is
low, and PREADY is low. The link and the APB port stay closed until
initialization ends, and the AXI4 master has nothing to send before then.

After the synchronized release each slice walks its NUM_SETS sets, one per
cycle, writing every tag invalid and every sharer and PLRU row zero. It then
raises lnk_rdy_o, which is high no later than NUM_SETS + 8 cycles after rst_n
rises. The data array is not initialized, and a line is read only after a
fill has written it. PREADY stays low until every slice has finished. An APB
transfer started in the first cycle after reset is held until then and
completes normally.

A reset of the block alone, in mid-traffic, has the effects listed below.

* Every line, owner record, sharer record and transaction in flight is lost.
  Memory keeps only what was written before the reset. A line whose write
  burst was cut by the reset has undefined contents in memory.
* Registers return to their reset values.
* The link recovers without a lost or extra credit. lnk_rdy_o falls at once,
  so each peer clears its counters, and after the walk the slice returns one
  credit per entry of each input buffer.
* The AXI4 slave and the APB master must be reset with the block or be idle,
  because a burst or transfer open at the reset is abandoned.
* Clients must be reset with the block or quiesced before it. A quiesced
  client has no request outstanding, owns no word and holds no S copy, and it
  self-invalidates its V copies before using them again.

A client may also be reset alone. While its level is low, the network, which
is the client's link peer, clears its counters toward the client and keeps
every flit for it until the client's link is up again (section 3.3). The
slice keeps its records, so such a client must first be quiesced as above.
The home can still list a quiesced client as a sharer and send it an Inv at
any time, and a reset loses every FWD that the client has taken, so the
client takes the two phases listed below before its reset.

1. Phase A. The client sends no new request other than ReqWB and writes back
   every word it owns (a MESI L1 writes back its M lines with PutM). Its link
   works as usual, so it takes and answers every FWD and returns FWD credits.
   Phase A ends when no request of the client is outstanding or waiting to
   be sent. Withholding FWD credits any earlier can deadlock, because a
   request of the client can park at the home behind a line hold that waits
   for an Inv or forward to this same client (rules 5 and 6 of section 7).
2. Phase B. The client lowers its level for at least 3 cycles, so the network
   clears its FWD credits, and raises it again. From then until the reset it
   returns no FWD credit, and it returns RSP and DAT credits as usual. It
   answers every FWD that it has taken, including one that arrives as late as
   the cycle in which its level rises again (section 3.2), until the last
   answer flit has been transferred. A client that sends a ReqWB in phase B
   returns to phase A first, returning the FWD credits it owes.
3. The client's reset is asserted, and its L1 is reset or invalidated with
   it, which drops every S and V copy. The reset may last a single cycle.
   After the reset its level rises and it returns every credit (section 3.2).

A client that ends its quiesce without a reset returns the FWD credits owed
for its free entries, once each, and sends requests again. A FWD or Inv that
the home sends the client during phase B or the reset waits in the network
and is answered once the link is up again. A reset of the whole block while a
client is quiescing must also reset the network and that client.

The translation units take both phases while their quiesce input is high,
and a native accelerator client must take them itself. The steps of the
units act on the level of quiesce, with the timing listed below, where cycle k
is the first cycle in which quiesce is high.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Unit
   * - k + 1 on
     - l1_req_ready is low for GetS, GetM and upgrades, and l1_acc_ready for
       every access. The MESI unit still takes PutM.
   * - a
     - The first cycle from k on with quiesce high, no request outstanding or
       waiting to be sent, and no L1 request presented that the unit may take
       (a PutM, or any request in cycle k)
   * - a + 2 to a + 4
     - lnk_rdy_o low
   * - a + 5 (R) on
     - lnk_rdy_o high, no FWD credit returned
   * - t + 1, t >= R + 3
     - quiet rises, where t is the first cycle from R + 3 on in which the FWD
       buffer is empty, no forward or Inv is served or held, no answer flit
       waits and none is in an output register, no request is outstanding,
       and no L1 response, fence or invalidate-all is pending

quiet then stays high while quiesce is high, unless the L1 of the MESI unit
presents a PutM. A PutM presented in phase B returns the unit to phase A in
the next cycle, so quiet falls, the FWD credits owed are returned, the PutM
is taken, and phase B starts again once its ReqWB has completed. The SoC
therefore asserts the unit's reset only while quiet is high and its L1 holds
no M line. When quiesce falls, the unit returns to normal operation, and in
the next cycle quiet is low and the L1 ready is no longer held low. A unit
past cycle a still keeps lnk_rdy_o low for its 3 cycles first. If quiesce is
still high after a reset, the unit starts again at phase A.

12 Commit report
================

The commit report is the one verification interface into a slice. It is
driven by the tag pipeline at T3 in every instance of shn_llc_slice, in both
builds, and a testbench monitor binds to it. Its signals are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Signal
     - Width
     - Meaning
   * - cm_valid_t3
     - 1
     - A report in this cycle
   * - cm_trk_t3
     - TRK_W
     - Tracker of the request
   * - cm_src_t3
     - CLIENT_W
     - Requester
   * - cm_txn_t3
     - 8
     - txn of the request
   * - cm_op_t3
     - 3
     - Request opcode (section 4.2)
   * - cm_laddr_t3
     - LADDR_W
     - Line address
   * - cm_wmask_t3
     - WORDS
     - Named words

Each request that is given a tracker is reported exactly once, in the pass at
which it is ordered on its words, except a request refused for a tag parity
error, which is never reported. The pass that reports each request is listed
below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request
     - Reporting pass
   * - Completes in its pass
     - That pass
   * - Takes a hold (forward, RvkO, Inv, ReqS to an O line, ReqWB of owned
       words, or ERR_OWNED)
     - The pass that takes the hold
   * - Miss
     - The pass that chooses the victim and starts the fill
   * - Parks
     - Not the parking pass. The replay pass that completes it or takes its
       hold, whichever comes first.
   * - Commit pass, install pass, maintenance operation
     - Never reported

The order of the reports that name a word is the order of the operations on
that word. The shadow memory keeps, for every word, its value and its owner.
It applies each reported request to its named words in report order, with the
effects of section 6.2, taking payload data from the Payload flits seen on the
link. A load or atomic result is checked against the value the word had at the
report. For a word owned by another client, the value returned is the owner's
value when it sent its FwdData, which the owner's model records. A request
that is later answered RspErr (ERR_OWNED or ERR_FILL) has no effect. Such a
request holds its words until its response, so no younger report names them
before that response and the model may apply the effect when the response
arrives.

13 Performance targets
======================

The targets are fixed by the customer's requirements. The conditions under
which each is measured are listed below. A target that is missed is reported
as missed, and the figures are not adjusted.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - Measurement
   * - 0.85 accepted requests per cycle per slice
     - Single-word requests to resident lines at uniform random addresses,
       with the seven request types in equal shares (ReqS on whole lines,
       ReqWB on words the client owns, ReqS left out in the accelerator-only
       build). Each client works on its own lines, lines used for ReqS are
       never owned, and no two outstanding requests name the same word.
       Clients always have a request ready, answer DataPull within 4 cycles,
       and the network adds no credit stall. The count of REQ flits taken by
       one slice over at least 10,000 cycles, after the first 1,000, divided by
       the cycles, is at least 0.85.
   * - Read hit to an unowned word within 16 cycles
     - One ReqV to an unowned word of a resident line with no other traffic
       and credits available. From acceptance to the cycle in which the first
       DAT flit is presented on lnk_dato is at most 16 cycles.
   * - Zero revocations for disjoint ReqO
     - Two accelerators repeatedly take ReqO on disjoint words of one line
       and write them back with ReqWB. CNT_RVK does not change and no RvkO
       appears on the link. No forward is sent either.
   * - One atomic per 4 cycles to a hot non-owned word
     - At least 1,000 ReqWT+data to one unowned word of a resident V line,
       sent back to back by one GPU translation unit and again by several
       clients. The time from the first RspWT+data to the last is at most 4
       cycles per atomic.
   * - 47 misses in flight and 23.5 bytes per cycle at 120-cycle memory
       latency
     - ReqV misses to distinct lines that are neither resident nor being
       written, with clean victims. The memory presents the first R beat 120
       cycles after the AR handshake and the rest back to back, and takes an
       AR every cycle. The number of outstanding reads reaches 47, and the
       fill bytes over at least 5,000 cycles divided by the cycles are at least
       23.5. The figure is reported next to 25.6, the requirements' 48 x 64
       / 120, which leaves out the pipeline.

14 Model-checking findings
==========================

The protocol was model-checked with rumur before its RTL was written, with one
model of the messages (three clients, one line of two words) and one of the
tag pipeline (one set, cycle by cycle, with S3, B1, victim-way reservation,
parking and replay). Both are run by make model, outside CI. The rules they
fixed are stated in sections 6 and 7 and in the microarchitecture. The
maintenance line operations of section 10.5, the whole-line rule for
line-granular owners (6.4) and the hold-lookup rule for parked requests that
wait for the looker (6.5) were added to both models after their RTL was
written. Each counterexample became a directed test case, listed below. The
top-level test test_maint_vb_park runs model_clean_vb_park and
model_clean_vb_replay, and test_line_take_parks runs model_line_take.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Counterexample
     - Rule that removes it
     - Test case
   * - Two parked requests wait for each other. The older one parked on a
       miss, replays with a one-word footprint and meets the line-wide park
       hold of a younger parked request, which waits for the older one.
     - A request parks on every hold of a tracker that has passed T3 and not
       completed, and on the holds of older parked requests that do not wait
       for it, never on those of younger parked requests.
     - model_park_cycle
   * - A ReqWB whose words were all the sender's releases its hold outside
       the pipeline while a request that found that hold is entering T3. The
       request parks on a tracker that is already free and is never woken.
     - A release clears the releasing tracker from every parked vector and
       from the vector entering T3 in that cycle, and a request whose vector
       becomes empty at T3 acts in that pass.
     - model_release_in_flight
   * - A clean that revoked owned words replays after its commit pass and
       looks up holds. A request allocated before the clean made its first
       pass after the clean's acting pass and parked behind it, so the
       clean parks behind the older parked request, which waits for the
       clean.
     - After the commit pass of its revocation a clean keeps its line hold,
       and its replay does not wait for the requests parked on the line
       (6.5).
     - model_clean_replay
   * - The writeback pass of a clean after its revocation finds no free
       victim buffer and parks with a parked hold, which the lookup of an
       older tracker passes over. An older request whose first pass was
       delayed acts on the line and completes before the clean, against
       the T3 order.
     - A line operation's hold counts for every lookup from its acting pass
       to its B response, also while it waits for a victim buffer (10.5.3).
     - model_clean_vb_park
   * - The same clean replays after its victim buffer wait and looks up
       holds. A request allocated before the clean passed T3 after the
       clean's acting pass and parked behind it. The clean counts that older
       park hold and parks behind it, and each waits for the other.
     - A hold lookup passes over the park hold of a tracker whose dependency
       vector names the looker (6.5).
     - model_clean_vb_replay
   * - A ReqO names one word of a line that a line-granular owner owns whole,
       and revokes every word but holds only the named one. A forwarded ReqV
       of another word acts beside it and reaches the owner after the owner
       gave up the line, so it is answered NotOwner.
     - Such a request holds the whole line (6.4).
     - model_line_take
   * - With S3 or B1 removed, two misses to one set reserve the same way
       (design review R3).
     - S3 and B1 as specified. The check passes with both in place.
     - model_same_set_misses

The decisions taken while writing the models are listed below, with the
place where each is stated.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Decision
     - Stated in
   * - A request compares the whole line against the holds when it acts on
       the line, and otherwise its named words. A parked request holds the
       footprint it parked with and recomputes it at each replay.
     - 6.2
   * - A ReqWB that finds its line absent or its words unowned completes in
       its pass with no fill and no write, and its pulled payload is dropped.
     - 6.2
   * - ReqO discards the old owner's data, so a client uses it only for
       words it writes whole.
     - 7, rule 9
   * - The requester is left out of the Inv fan-out and the sharer vector is
       cleared. A MESI upgrade keeps its S copy until RspO+data replaces it.
     - 6.2, 7, rule 1
   * - ReqS data that must not be installed is discarded even when RspS
       arrives after the response of the client's later request.
     - 7, rules 1 and 5
   * - A forwarded ReqS goes to a single S-capable owner, which may keep S
       only when it owned the whole line and still holds it. An owner that
       answers from its writeback copy keeps nothing.
     - 6.4, 7, rule 11
   * - No NotOwner reaches the home when clients keep section 7.
     - 8.3
   * - The protocol needs only the general requests of one client to reach
       the home in order. FWD, RSP and DAT may be reordered.
     - 3.3
   * - Victim choice skips every held way, parked holds included.
     - 6.5

..
   ============================================================================
   architecture.rst : slice microarchitecture of shn_llc
   ============================================================================

=================================
Schilthorn LLC microarchitecture
=================================

1 Design
========

shn_llc holds the reset synchronizer, NUM_SLICES instances of
shn_llc_slice and the shared register block shn_llc_regs. Each slice is a
complete home for its share of the address space, with its own link, its own
AXI4 master and no path to another slice. What is seen at the ports is
specified in the interface specification. This document describes how a slice
is built, so that the designers of its units share one picture of it.

A slice is a one-request-per-cycle tag pipeline fed by a pool of transaction
trackers, with a banked data array behind it. A request is checked at ingress,
given a tracker, issued into the tag pipeline and decided at T3. A hit with
nothing to wait for completes in that one pass. A request that must wait for
a forward answer, an Inv ack, a fill or owner IDs takes a hold on its words or
line at T3, waits in its tracker, and finishes with a commit or install pass.

2 Units
=======

The units of a slice and their files are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Unit
     - Module
     - Job
   * - Network port
     - shn_llc_netport, shn_link_credit
     - Input buffers, per-class output registers and RSP arbitration. The
       link-ready levels, credit return and output credit counters are in
       shn_link_credit, which the translation units also use.
   * - Ingress
     - shn_llc_ingress
     - Decode and checks of REQ, RspErr for refused requests, the general and
       writeback request paths into the tracker
   * - Tracker
     - shn_llc_trk
     - NUM_TRACKERS entries, allocation with the reserved writeback tracker,
       payload pull, issue, dependency vectors, answer counting, completion
   * - Tag pipeline
     - shn_llc_tp
     - Issue, T1 to T3, hit and victim choice, hold lookup, the protocol
       decision, tag parity, the commit report
   * - Sharer directory
     - shn_llc_shr
     - Sharer RAM and Inv fan-out, one Inv per cycle (full build only)
   * - Owner engine
     - shn_llc_owner
     - Forwards and RvkO grouped by owner, the FWD output shared with the
       Inv fan-out, decode of client RSP and DAT flits (answers and
       payloads), the ReqWB and ReqS owner-ID checks
   * - Line buffers
     - shn_llc_lbuf
     - One line per tracker, banked by chunk
   * - Response builder
     - shn_llc_resp
     - RSP and DAT responses from the line buffer or the data result
   * - Data unit
     - shn_llc_data, shn_llc_data_bank, shn_llc_merge, shn_llc_amo
     - Four banks, per-bank queues, SECDED, merge, atomics, owner-ID words,
       B3, the result buffer
   * - Miss unit
     - shn_llc_miss, shn_llc_axi_rd, shn_llc_vbuf, shn_llc_axi_wr
     - Fills and the AR and R channels, victim buffers and the write-pending
       table, victim writes and the AW, W and B channels
   * - Maintenance sequencer
     - shn_llc_maint
     - Line operations of a maintenance command, the lost-ownership log and
       the match of writebacks of lost words
   * - Register block
     - shn_llc_regs, shn_llc_regs_maint, shn_llc_regs_log
     - APB slave, registers, maintenance command, counters, first-error
       capture, interrupt, one instance in shn_llc for all slices

The tracker and the tag pipeline are each split into the modules below. The
top module of the tracker holds the allocation, and the top module of the
tag pipeline holds no state of its own. Each connects the others.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - shn_llc_trk
     - Allocation, same-client order, the ECC error log
   * - shn_llc_trk_ent
     - Entry phase, holds, waits, answer count and victim state, their
       update from every event, entry status vectors
   * - shn_llc_trk_word
     - Payload byte enables, forwarded, answered and NotOwner words, the
       owner ID and keep flag from the owner engine, fill and answer poison
   * - shn_llc_trk_room
     - Sleepers and woken waiters for owner-engine, Inv fan-out and victim
       buffer room
   * - shn_llc_trk_iss
     - Issue candidates (S2, S2a, S3), the issue pick and the issue field mux
   * - shn_llc_trk_age
     - Age matrix, oldest candidate per class
   * - shn_llc_trk_hold
     - T2 hold lookup and held ways
   * - shn_llc_trk_rsp
     - RSP and DAT response arbitration, victim buffer release
   * - shn_llc_trk_mnt
     - Line operation state: write-pending entry, B response wait, error
       bit and completion report to the sequencer
   * - shn_llc_tp
     - Data reservation at issue, line buffer read request, sharer RAM
       ports, connection of the stages
   * - shn_llc_tp_stage
     - Pass head at T1 and the request bundle registers from issue to T3
   * - shn_llc_tp_tags
     - Tag walk after reset, one set-index register per RAM group, tag and
       PLRU RAMs with their registered writes
   * - shn_llc_tp_t2
     - B1 and B2 bypasses, way compare, parity, victim choice, T2 to T3
       registers
   * - shn_llc_tp_t3
     - Footprint and dependencies, tag row update, B1 register, reports
   * - shn_llc_tp_dec
     - The T3 protocol decision: pass select, atomic operand and poison of
       the data command
   * - shn_llc_tp_dec_req
     - Decision of the request pass: hits, misses and victims, parking,
       forwards, Inv jobs, line operations
   * - shn_llc_tp_dec_upd
     - Decision of the commit and install passes, the merge of answered
       words into the line state

The blocks below, in rtl/common, are shared by the units and the
translation units.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - shn_fifo
     - Synchronous flop FIFO with count, used for every small queue
   * - shn_fifo_ram
     - FIFO held in shn_ram_1r1w, with a head register fed from the RAM
       read data or straight from a push (section 10), used for the DAT
       queue
   * - shn_rr_arb
     - Round-robin arbiter
   * - shn_link_credit
     - Link-ready levels, credit return and output credit counters
   * - shn_secded_enc, shn_secded_dec
     - SECDED(72,64) encoder, and decoder with correction
   * - shn_ram_1rw, shn_ram_1r1w
     - RAM wrappers, with the ASAP7 tilers shn_ram_1rw_asap7 and
       shn_ram_1r1w_asap7 (section 10)
   * - shn_ram_1r1w_lw
     - shn_ram_1r1w with a registered write and a late-write bypass per
       write lane (section 10.1)
   * - shn_rst_sync
     - Reset synchronizer, asynchronous assertion and synchronous release

3 Request flow
==============

A REQ flit enters the general or writeback input buffer of the network port by
opcode. Ingress pops the head of each buffer, checks it and presents a decoded
request to the tracker one cycle later, or sends RspErr itself. The tracker
allocates an entry to a general request only while more than one entry is
free, so one entry is always left for ReqWB. ReqWT, ReqWT+data and ReqWB send
DataPull at allocation and wait for their payload in the line buffer. A
request is eligible for issue when its payload is complete and no older
request of the same client on an overlapping word is still waiting for issue.

The hit path has the stages listed below. It takes 12 cycles from the REQ flit
to the first DAT flit, within the 16 that the interface specification allows.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Cycle
     - Stage
     - Work
   * - 1
     - Ingress
     - Buffer head decoded and checked
   * - 2
     - Allocate
     - Tracker entry written
   * - 3
     - Issue
     - Arbitration (S2), set spacing (S3), data-unit room (S1)
   * - 4
     - T1
     - Tag, sharer and PLRU RAM reads, issue fields read from the tracker
   * - 5
     - T2
     - Way compare, parity, hit, victim choice, hold lookup, B1
   * - 6
     - T3
     - Decision, tag, sharer and PLRU writes, commit report, data command
   * - 7
     - Bank queue
     - Waits only while the bank is busy
   * - 8
     - SRAM
     - Bank read
   * - 9
     - ECC
     - Correction and owner-ID vote
   * - 10
     - Merge
     - Merge or atomic, result out
   * - 11
     - Response
     - Flit formatted
   * - 12
     - Output
     - Output register, flit on the link

Stages may be added for timing as long as the bypasses cover every stage
between a read and its write.

Issue registers only the pick, the pass kind, the opcode and the line
address, which the response reservation and the RAM read addresses need in
that cycle. The other fields of the pass are read from the tracker entry in
T1 through the registered pick, so the wide field mux does not follow the age
order in one cycle. The entry cannot change in between, because a freed entry
is written again no earlier than the end of T1.

A request that is answered with data issues only while the DAT queue of the
response builder has a free entry, which issue reserves. A line buffer
response waiting for its read keeps the last free entry, so that issue waits
a cycle rather than the read. The read is then checked against registers
only, and the issue pick does not reach the line buffer grant.

4 Tag pipeline
==============

4.1 Passes
----------

Three kinds of pass use the tag pipeline. A request pass is the first issue or
a replay of a request. A commit pass writes the final line state of a request
that waited for answers or owner IDs. An install pass writes a filled line into
the tag and data arrays and completes the request that missed. Issue priority
(S2) is install and commit passes first, then replays, then new requests, then
maintenance, with age order inside each class, over the trackers not held
back by rule S2a. Only request passes are reported on the commit report.

4.2 Stalls and bypasses
-----------------------

Only requests to the same set can interact, because holds, ways and victims
are per line. These are the only stalls and bypasses of the slice.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Name
     - Rule
   * - S1
     - An operation waits in its bank queue while the bank is busy, and issue
       stops while dp_room is low, so the bank queues never overflow.
   * - S2
     - Issue priority is install and commit passes, then replays, then new
       requests, then maintenance, oldest first inside each. A maintenance
       pass that has waited MAINT_STARVE cycles goes ahead of all of them.
   * - S2a
     - A tracker that issued while another non-maintenance tracker was
       ready to issue does not issue again until that tracker has issued or
       is no longer ready. A forced maintenance pass is exempt. Ready means
       a candidate under S2 whatever S1 and S3 allow, and a pass that needs
       a DAT queue entry is ready only while one is free (interface
       specification, section 6.6). The ready tracker whose wait began
       first is never held, so issue idles only when every unheld ready
       tracker is blocked by S3, or while S1 stops issue.
   * - S3
     - Issue never sends a pass to a set in the cycle after a pass to the
       same set. A younger pass therefore reads the RAMs no earlier than the
       cycle in which the older one writes them, and its T2 hold lookup sees
       every hold the older one took.
   * - B1
     - The registered T3 write of tag, state, sharer vector or PLRU bits is
       forwarded into T2 of a pass to the same set whose RAM read fell in the
       cycle of that write.
   * - B2
     - The same write, one cycle older, is forwarded into T2 of a pass to the
       same set whose tag and PLRU read fell in the cycle the write reached
       the RAMs (section 10.1).
   * - B3
     - The data unit forwards the newest value of a granule to a younger
       operation on that granule that has read the array but not yet merged.

S3 removes any combinational path from T3 into T2, so the T3 decision and its
RAM writes start from registers. This is what lets the hold lookup, the
decision and the writes each fit one 2.5 ns cycle. B1 takes priority over B2,
and S3 keeps them from naming the same set in one cycle. The sharer directory
and the line buffers have late-write bypasses of their own (section 10.1),
which are not seen at their ports.

4.3 Decision at T3
------------------

T3 decides from the line state, the owned mask, the sharer vector and the
named words. It sees no owner IDs, because they live in the data array. The
cases that need an owner ID are therefore resolved after T3.

* ReqWB clears the owned bits of its named owned words at T3, sets dirty and
  holds the words. The data unit writes only the words whose stored owner ID
  is the requester (dp_cmd_own_check). When every word matched, the hold is
  released from the data result and the ReqWB takes no further pass. A commit
  pass runs only when a word was found owned by another client, and sets its
  owned bit again before the hold is released. A stale ReqWB that wrote no
  word leaves the line dirty without a write. A second pass for every ReqWB,
  which avoided this, cost the uniform mix most of its throughput margin,
  because T3 takes one pass per cycle.
* ReqS to an O line holds the line. The owner engine reads the owner IDs and
  chooses a forwarded ReqS or RvkO, and a commit pass writes the S state and
  the sharer vector.
* A request naming owned words holds them, and the owner engine checks the
  owner IDs for the requester (ERR_OWNED) before it sends any forward.

A miss chooses its victim at T2 and, at T3, takes the victim's tag, state,
owned mask and sharer vector into its tracker, allocates a victim buffer and
writes the new tag in the fill-pending state into the victim way. The next
miss to the set therefore never picks the same way. Victim choice takes an
invalid way first, then tree-PLRU among the unheld ways with no owned words,
then tree-PLRU among the unheld ways. A miss with no unheld way, or with a
valid victim and no free victim buffer, parks.

A line is in S exactly when its sharer vector is not empty. T3 keeps the two
consistent on every write, and the eviction decides the back-invalidation from
the victim's state alone, so the sharer row only supplies the Inv targets.

5 Holds, parking and replay
===========================

A tracker holds the words it acts on from its T3 pass until it completes, and
the whole line when it acts on the line (fill, eviction, Inv fan-out, ReqS to
an O line). A miss holds both its line and the victim line until its install
pass. The victim hold outlives the victim's move to the victim buffer, so a
line operation on the victim parks until the miss completes and then finds
the write in the write-pending table. A request that completes inside the
pipeline takes no hold, because the in-order pipeline orders it.

The hold lookup runs in T2 against every tracker (a CAM on line address with a
word mask per entry). A request whose words meet an older hold parks at T3
with a dependency vector naming the holders. A parked request holds its own
words, so nothing younger overtakes it. When its vector is empty it is issued
again, oldest first, and recomputes its footprint from the line state it then
reads. The lookup counts every hold of a tracker that has passed T3 and not
completed, and the holds of older parked trackers. The hold of a younger
parked tracker is ignored, because counting it lets two parked requests wait
for each other when a replay finds a smaller footprint than the one it parked
with (model case model_park_cycle). The park hold of a tracker whose
dependency vector names the looking tracker is ignored too, because the
looker was ordered ahead of it when it parked. Without this, a request that
parks with its hold kept and an older request parked behind it (for example
a ReqWB that waited for its payload while an atomic issued) wait for each
other.

An atomic parks with its hold kept from the commit pass of its revocation or
the install pass of its miss, and a clean of an O line from the commit pass
of its revocation. The entry marks such a hold as kept (khold_q). A later
park of the entry for a victim buffer, the write-pending table or
owner-engine or Inv room keeps the hold a full one (hpark clear), so older
parked requests still wait behind it and no other tracker revokes the same
words meanwhile.

A pass that parks while keeping an acting hold replays with an ordinary
lookup. These are the commit pass of an atomic's revocation, the install pass
of an atomic's miss and the commit pass of a clean's revocation (section 9).
Any request that meets such a hold parks behind it with a dependency vector
naming the holder, so its park hold does not count in the replay's lookup,
and the replay acts ahead of it whatever its age.

A write or ReqO that names an owned word of a fully owned line acts on the
whole line (section 6). While a ReqWB of the line is in flight its owned bits
are cleared, and a stale ReqWB restores those owned elsewhere only in its
commit pass, so such a request also acts on the whole line when the T2 lookup
finds an acting ReqWB hold on the line (tk_t2_wb_line), and parks until the
ReqWB is done.

A release clears the releasing tracker's bit in every parked tracker's
dependency vector, in the vector held in the T3 input register and in the T2
result of that cycle. A request whose vector becomes empty at T3 does not park
and acts in that pass. Without this, a ReqWB that releases its hold from the
merge result, outside the pipeline, can leave a request parked on a free
tracker (model case model_release_in_flight). Releases by commit and install
passes cannot meet this case, because S3 keeps T2 and T3 from holding passes
of the same set in one cycle. Same-client order needs no hold, because a
request is not issued before an older request of the same client on an
overlapping word has been issued, and the in-order pipeline keeps them in
that order.

A request that parks for a resource rather than a hold replays when the
resource may have become free. A wait for the write-pending table ends when
the table reports the line written, and a wait for an unheld victim way at
any hold release or owner-engine or Inv job done. Victim buffers,
owner-engine room and Inv fan-out room are given out one slot at a time,
because every woken request replays ahead of new requests and all but one of
them would park again. A buffer freed (last W beat accepted, or dropped) or a
job done wakes only the oldest request parked for room of that kind, and a
request parking in the cycle of the release takes that slot itself. While
requests sleep on room of a kind, T3 sees that room only in a pass of a woken
one, so a pass issued before the wake cannot take the slot and every other
request that needs the room parks behind them. While room of a kind is free,
requests still wait for it and no woken request of that kind can issue or is
in the pipeline, the oldest waiting one is woken too. A woken request that
parks for another reason, or finds the room taken by another woken request,
therefore leaves no room unused while others wait.

Requests to disjoint words of one line do not meet in the lookup and proceed
concurrently, which is the non-blocking ownership transfer of the reference
talk "Spandex: Flexible Heterogeneous Coherence Interface" (section "Spandex
LLC").

6 Owner engine and sharer directory
===================================

Owner IDs come from the data array, so a forwarding request reads its line in
the data pipeline (result kind DK_OWN or DK_LBUF). The owner engine groups the
named owned words by owner and sends one FWD per distinct owner per cycle. It
writes the data of the answers into the tracker's line buffer, or into the
victim buffer for an eviction, and the tracker counts the answers.

An answer of the wrong kind counts as the expected one, and a named word that a
FwdData leaves out counts as answered. Ownership then changes as for a full
answer, and neither case is logged. The tracker records only the words that
FwdData carried or NotOwner gave up (rx_q), so a FwdAck or InvAck to a forward
that needed data leaves its words missing. When its waits complete, the
granules of the missing words join the answer poison (apois_q), except the
named words of a ReqO and the words that a ReqWT writes in full. The DK_LBUF
or DK_OWN result writes zeros into the forwarded words of the line buffer
before any answer can arrive, keeping the bytes of a ReqWT payload. A missing
or NotOwner word therefore reaches the response and the commit pass as zeros
under its poison, and the owner IDs that the array holds there are never
copied. Poison from an owner's FwdData is not recorded for a granule that the
ReqWT payload covers in every byte, and the commit pass of a ReqWT does not
store NotOwner poison there, because the write replaces the whole granule.
For a ReqO or ReqO+data the owner poison of a granule whose words are both
named, and a named lost word without a revoked unnamed word in its granule,
go to dpois_q, which reaches the response but not the array. An eviction
instead writes the missing words of its victim buffer as zero and poisoned
(the vpz request to the owner engine), as it does for NotOwner. The
revocations of a maintenance operation treat such a word as NotOwner.

The engine keeps all five bits of each voted owner ID (dp_res_vote), because
an ID cut to CLIENT_W bits would name a wrong client or none. Owned words
whose ID is NUM_CLIENTS or more form one step of their own, in which nothing
is sent. The engine counts the step as a forward sent and, in the same cycle,
passes the tracker a NotOwner answer for its words on the an_rsp port, so
the tracker's count, poison and commit are those of a NotOwner answer. The
RSP input is held for that cycle. The victim buffer write of an eviction's
data result already poisons such words, because the internal answer has no
victim buffer write of its own. The step is logged with the voted ID.

A write or ReqO that names an owned word of a fully owned line holds the whole
line and passes every owned word to the owner engine (tp_up_fwd_words). The
engine sends a line-granular owner (LINE_OWNERS) all of its words, with RvkO
unless the request names them all, and sends any other owner only its named
words. The words left with their owners are reported on oe_left_valid,
oe_left_trk and oe_left_words and dropped from the tracker's forwarded set,
so the commit pass does not clear their ownership. The commit pass of a ReqO
writes the data of the other revoked words and clears their owned bits. A
ReqWB that crosses an RvkO is resolved by the client obligations. The owner answers the RvkO from its writeback copy,
and the later ReqWB finds the words no longer owned. A ReqO that crosses an
eviction is resolved by holds. The eviction holds the line, so the ReqO parks,
replays after the eviction and misses.

The sharer directory (full build only) holds a NUM_CLIENTS-bit vector per way.
It adds sharers on ReqS. On a write to an S line, an eviction or a maintenance
operation T3 hands it a job with the sharers to invalidate, the requester left
out, and it sends one Inv per cycle. The owner engine takes the InvAcks with
the other answers, and the tracker counts them. The line stays held until the
last ack. Inv and forwards share the FWD output, which the owner engine gives
to each in turn while both wait. A flit that waits for a FWD credit keeps the
output until it is taken. A ReqWT, ReqWT+data or ReqO to an S line writes the
array in its T3 pass, because the held line cannot be read by anyone else
before the acks arrive, and its response waits for the last ack.

7 Data unit
===========

The data array has four single-port banks with 288-bit rows, one 32-byte chunk
and 32 check bits each. The chunks of a line sit in different banks, so a line
is read or written in one cycle. Every write is a read-modify-write through the
merge unit, which corrects, merges the enabled bytes of the named words,
applies the atomic and re-encodes. Owner-ID words are written with the owner
ID five times and read by majority vote. Poison is stored as the check bits
XORed with ECC_POISON_MASK. B3 lets atomics to one word run back to back, so
with S3 and the read and write of a one-port bank one atomic per word can
complete every 2 cycles.

The core sends one command per cycle while dp_room is high. The data unit
never refuses a command and returns one result per command, in command order
per granule, within DP_LATENCY + 1 cycles when unloaded.

Results are put back in command order by a result buffer of DP_ROB_DEPTH
slots. Each bank writes its chunk results, 256 data bits with their poison,
owner, match and error information, into a one-read one-write RAM of its own
(shn_ram_1r1w), one row per slot. A row has 320 bits at every client count,
because it keeps the whole five-bit voted owner ID of each word. The four
RAMs hold 20,480 bits and map to macros. Each RAM reads the slot
after the head in every cycle, with the address taken from a register, so a
slot has its data in the cycle it becomes head and a head that retires every
cycle keeps one result per cycle. A chunk written in the cycle of that read
is missed by it and is taken from a late register that holds the last chunk
each bank wrote. A chunk that arrives while its slot is head is taken
straight from the bank, and a hold register per bank keeps the chunk of a
head that waits.

The result leaves the data unit from its result register and reaches the
tracker, the owner engine and the response builder in that cycle. A DK_LBUF
or DK_OWN result is written into the line buffer one cycle later, from a
register in the response builder. The line buffer's grants to fill beats and
network flits feed tracker issue in the cycle they are given, so a grant that
waited on the data result would chain the result register through issue, the
tag pipeline and the response builder in one cycle. The tracker reads that
line no earlier than two cycles after the result, so the read always follows
the write, and no fill beat or owner data can be written to the line at that
time. The core checker asserts both.

8 Miss unit
===========

A fill is requested the cycle after the miss's T3 pass, once the write-pending
table has no entry for the line. The AR carries the tracker index as its ID.
Beats go to the core in R order. A ReqV's response leaves from the beats as
they arrive, and an install pass writes the line after the last beat. The
install pass may issue in the cycle of the last beat only when that beat is
certain to be taken, which is known from registers (DAT credit present and no
data result writing the line buffer). Otherwise it issues in the next cycle,
because the beat grant itself comes too late to feed the issue pick. After a
read error the miss unit marks the failing beat and every later beat of the
burst as failed and reports one error at the last beat.

A victim buffer receives the victim's array data and any revoked words, and
writes the line to memory when it is dirty or held revoked words. It is free
once its last W beat is accepted, and its address stays in the write-pending
table until the B response. The AW carries the buffer index as its ID.

9 Registers and maintenance
===========================

shn_llc_regs holds the global registers, the interrupt and the read
multiplexer. The maintenance command registers and the command fan-out sit
in its submodule shn_llc_regs_maint, and the per-slice counters and capture
registers, with their read data, in its submodule shn_llc_regs_log. Slices report events as
one-cycle pulses and errors with their capture fields.

9.1 Command fan-out
-------------------

An accepted go write captures the command and, in the next cycle, pulses
mt_start to each slice that runs it: the home slice of the address for an
address command, every slice otherwise. A pending bit per slice is set with
the start and cleared by that slice's mt_done pulse, which carries mt_err.
MAINT_STATUS busy is the OR of the pending bits, and the cycle it falls sets
done and IRQ_MAINT_DONE.

9.2 Sequencer
-------------

Each slice has one shn_llc_maint. It turns the command into line operations
and offers them to the tracker on a valid and ready port, at most
MAINT_INFLIGHT at a time. An all command steps the set first and the way
second, so consecutive operations go to different sets and do not meet the
S3 spacing. The tracker returns one completion per cycle with its error bit,
and the slice is done when nothing is left to offer and every operation has
completed.

A way dropped with a failing tag entry is logged from the data read of the
pass that rewrites it. The sequencer queues each drop and pairs it with the
next DK_LOST result, because data results leave in command order. The client
vector is decoded from dp_res_vote, which keeps all five bits of each voted
owner ID, so a word whose ID is NUM_CLIENTS or more names no client.

9.3 Line operations in the tracker
----------------------------------

A line operation takes a tracker ahead of a general request, under the rule
that keeps one tracker for ReqWB. It carries the internal opcode OP_MAINT with
a whole-line word mask, so the hold lookup, parking and replay treat it as a
request on the whole line. Its passes issue below new requests, and a counter
lets one through after MAINT_STARVE cycles of waiting. No pass of it is
reported or counted as a hit or miss.

A set-and-way operation first makes a lookup pass that reads the named way.
If the way is valid (fill pending included) the pass writes the line address
into the tracker and the operation replays as an address operation, so every
later step checks holds on the real line. Nothing searches a RAM. The
decision at T3 for an address operation is listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Line
     - Action at T3
   * - Held, or fill pending
     - Park, as any request
   * - Present or absent, with a write-pending entry
     - Park on the write-pending table, as a miss does
   * - Absent, or clean and unowned for a clean
     - Complete
   * - Owned, for a clean
     - DK_OWN read and owner-engine job as for a ReqWT with no bytes. The
       answers go to the line buffer, a commit pass writes them into the
       array with the line dirty, and the operation replays.
   * - Dirty, for a clean
     - Tag written clean with state and sharers kept. DK_VIC read into a
       victim buffer and written to memory.
   * - Valid, for an invalidate
     - Tag written I. The line takes the eviction path of a miss victim:
       RvkO to each owner into the victim buffer, Inv to every sharer, DK_VIC
       read when dirty or owned, write to memory.

After the commit pass of a clean's revocation the operation keeps its line
hold and replays. The requests parked on the line wait for it, so their park
holds do not count in its lookup (section 5).

The operation holds the line and its way from its acting pass until its
write has had its B response. The victim buffer reports the write-pending
entry it gave the write, and the tracker waits for that entry's release.
Keeping the way held means no eviction of the same line can start a second
write while the first is outstanding, so the memory never sees two writes to
one line at once. A double error on the victim read is logged with the line
address as for an eviction, and the granule is written with its WUSER bit.

9.4 Lost-ownership log
----------------------

The lookup pass of an invalidate by set and way, or of all, whose named way
fails tag parity writes that way invalid with good parity. When the entry as
read has owned words or its dirty bit, the same pass also sends a DK_LOST
read of the whole way to the data unit and the operation waits for its
result. The tag pipeline hands the set, way, owned mask and dirty bit to
shn_llc_maint, which keeps them in a queue of MAINT_INFLIGHT entries. Data
results leave in command order, so each DK_LOST result belongs to the head
of that queue. The sequencer takes the voted owner IDs of the owned words
from the result, builds the client vector and pulses log_lost_valid with the
captured fields one cycle later.

The same unit watches the commit report. A ReqWB reported in a pass that
completes it has written nothing, and it is compared in the next cycle with
the slice's LOST_INFO, LOST_WORDS and LOST_OWNERS as they stood in the cycle
of the report (rg_lost_*, registered). A match on set, client and words
pulses log_wbl_valid, which the register block captures in PROTO_INFO with
the lost-writeback bit.

10 RAMs and queues
==================

Every RAM sits behind shn_ram_1rw or shn_ram_1r1w, which have a behavioral
model. Under SHN_ASAP7 a RAM over 4,096 bits maps to ASAP7 fakeram7 (one
port, no write mask) or fakeregfile (one read and one write port, bit write
mask), and a RAM of 4,096 bits or less stays in flops. The RAMs of one slice
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - RAM
     - Ports
     - Shape
   * - Tag
     - 1R1W
     - NUM_SETS rows of NUM_WAYS entries, each holding from bit 0 the tag,
       the owned mask (bit w for word w), the state, dirty and parity, one
       RAM per group of eight ways (two at 16 ways)
   * - Sharer (full build)
     - 1R1W
     - NUM_SETS rows of NUM_WAYS x NUM_CLIENTS bits
   * - PLRU
     - 1R1W
     - NUM_SETS rows of NUM_WAYS - 1 bits
   * - Data
     - 4 x 1RW
     - NUM_SETS x NUM_WAYS x LINE_BYTES / 128 rows of 288 bits per bank
   * - Result buffer
     - 4 x 1R1W
     - DP_ROB_DEPTH rows of 320 bits per bank
   * - Line buffers
     - CHUNKS x 1R1W
     - NUM_TRACKERS rows of 256 bits with a byte write mask, one RAM per
       chunk
   * - Atomic operand bank
     - 1R1W
     - NUM_TRACKERS rows of 260 bits (one chunk and its four poison bits)
   * - DAT queue
     - 1R1W
     - RS_DAT_DEPTH rows of one whole response, LINE_BYTES x 8 + WORDS +
       GRANULES + CLIENT_W + TRK_W + 11 bits (558 in the full-size
       configuration)
   * - Fill addresses
     - 1R1W
     - NUM_TRACKERS rows of LADDR_W bits, read for the log of a read error
       (flops at every legal size)
   * - Victim buffers
     - 1R1W
     - NUM_VBUFS rows of one line, with a word write mask (flops with 8
       buffers of 64 bytes, where the store holds 4,096 bits)

The DAT queue is an instance of shn_fifo_ram, which keeps whole entries in
its RAM. Its head is the RAM read data or a head register, which takes the
read data once the RAM must read the next entry. The RAM read enable and
address come from registers only, so a pop does not reach the macro pins,
and push and pop are therefore not gated by the full and empty flags. A
push into an empty queue is also loaded straight into the head register, so
an unloaded response sees no RAM read and the hit path of section 3 keeps
its 12 cycles. A push that meets the pop of the last entry from the RAM read
data goes through the RAM, and empty then stays asserted for one cycle while
the count is one. The bound checkers shn_fifo_ram_chk and
shn_fifo_ram_formal_chk check the use, the stage count and the flags, and
compare the head with a reference copy of the queue.

10.1 Registered RAM inputs
--------------------------

Every macro input pin of the tag, PLRU, sharer and line buffer RAMs is
driven from a flop of the unit that holds the RAM, so these units can be laid
out one by one without a path from a unit input to a macro pin. A write is
registered in that unit and reaches the RAM one cycle after it is
presented. A read that falls in that cycle misses it and
gets the written value through a bypass of the same unit. Seen from its
ports, each unit therefore behaves as if the write had landed at once. Apart
from the tag pipeline, the write register and the bypass are those of one
wrapper, shn_ram_1r1w_lw, which merges the registered write into the read
data lane by lane under its write mask. The wrapper drops a write with no
lane set at its register, so a store with one lane ties its mask pins and no
flop drives them all. The registers and bypasses are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - RAM
     - Registered inputs
     - Bypass
   * - Tag, PLRU
     - The B1 registers drive the write data, and enable and set are
       registered per RAM. The read set is registered at issue.
     - B2 in T2 for a pass that read the set in the cycle of the write
   * - Sharer
     - Read presented by the tag pipeline in the issue cycle (sd_rd_en,
       sd_rd_set) and registered in shn_llc_shr. Write presented in T3
       (sd_wr_en, sd_wr_set, sd_wr_row) and registered there.
     - In the wrapper. The row of a write that lands in the cycle of a read
       of its set replaces the RAM row in the next cycle. B1 still covers a
       read in the cycle the write is presented.
   * - Line buffers, atomic operand bank
     - Port A (tag pipeline) presented in T1 for a read in T2. Port B
       (response builder) is read ahead from the tracker it presents, and
       granted only when that tracker was read in the cycle before, so its
       data still follows the grant by one cycle. Writes registered with their
       byte enables after the bank arbitration.
     - In the wrappers, byte by byte, for a read in the cycle a write of the
       same tracker lands
   * - Victim buffers
     - Writes registered with their word mask. The W beat read takes its
       enable and address from registers only. Up to three beats are read
       ahead of the W channel into the W output register and a prefetch
       pair, so axi_wready reaches no RAM pin.
     - In the wrapper, word by word, for a W beat read in the cycle after a
       write of the same buffer

Port B is read ahead while it presents a request and in the cycle after a
grant, when the next request may already be waiting. A request that first
appears while port B is idle is therefore granted in the cycle after it
appears, and back-to-back line buffer responses leave at one every two
cycles. The hit path of section 3 does not use the line buffer.

Bound checkers compare every read with a shadow array that takes each write
in the cycle it is presented: shn_llc_tp_ram_chk checks the tag, PLRU and
sharer rows that reach T2, shn_llc_shr_chk the sharer rows at the directory
ports and shn_llc_lbuf_chk the line buffer and atomic operand reads at the
line buffer ports.

The other RAMs are not built this way. The result buffer reads from a
registered address and the DAT queue starts its reads from registers only,
but the DAT queue is written from the data result and the line buffer read
data, and the victim buffers from registered outputs of the owner engine.

10.2 Queues
-----------

The queues of one slice are listed below. Every one except the DAT
response queue and the result buffer is held in flops.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Queue
     - Entries
     - Contents and store
   * - General and writeback REQ buffers
     - REQ_GEN_DEPTH, REQ_WB_DEPTH (8, 4)
     - REQ flits, in shn_llc_netport
   * - RSP and DAT input buffers
     - RSP_IN_DEPTH, DAT_IN_DEPTH (8, 8)
     - Client-to-home flits, in shn_llc_netport
   * - DAT response queue
     - RS_DAT_DEPTH (8)
     - One whole DAT response per entry, RAM in shn_llc_resp (section 10)
   * - Owner engine jobs
     - OE_DEPTH (4)
     - Forward and RvkO jobs with their owner IDs
   * - Inv fan-out jobs (full build)
     - SD_DEPTH (4)
     - Sharer vector, line and tracker of each fan-out
   * - Bank queues
     - DP_QUEUE_DEPTH (8) per bank
     - Data-unit operations waiting for their bank
   * - Result buffer
     - DP_ROB_DEPTH (16)
     - Results in command order, RAM per bank (section 7)
   * - AR queue
     - NUM_TRACKERS
     - Fill reads waiting for the AR channel
   * - AW and W queues
     - NUM_VBUFS each
     - Victim buffers waiting for AW and for their W beats
   * - Write-pending table
     - NUM_VBUFS + NUM_TRACKERS
     - Line address of every victim write until its B response, compared
       with a line address in every cycle
   * - Lost-ownership reads
     - MAINT_INFLIGHT
     - Set, way, owned mask and dirty bit of each dropped way whose read is
       outstanding, in shn_llc_maint

The depths OE_DEPTH, SD_DEPTH and RS_DAT_DEPTH are in shn_core.vh, and the
data-unit depths in shn_data.vh.

11 Internal interfaces
======================

11.1 Network port
-----------------

The network port connects to the link (interface specification, section 3)
and to the units through the signals below.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Signals
     - Dir
     - Meaning
   * - init_done
     - in
     - Tag walk finished, lnk_rdy_o may rise
   * - np_link_up
     - out
     - Both link-ready levels high, as registered
   * - np_reqg_valid, np_reqg_flit, np_reqg_pop
     - out, out, in
     - General REQ buffer head, pop returns a credit
   * - np_reqw_valid, np_reqw_flit, np_reqw_pop
     - out, out, in
     - Writeback REQ buffer head
   * - np_rspi_valid, np_rspi_flit, np_rspi_pop
     - out, out, in
     - Client-to-home RSP buffer head
   * - np_dati_valid, np_dati_flit, np_dati_pop
     - out, out, in
     - Client-to-home DAT buffer head
   * - np_fwdo_valid, np_fwdo_ready, np_fwdo_flit
     - in, out, in
     - FWD out
   * - np_rspo_valid, np_rspo_ready, np_rspo_flit
     - in, out, in
     - RSP out from the core
   * - np_erro_valid, np_erro_ready, np_erro_flit
     - in, out, in
     - RSP out from ingress, round robin with the core
   * - np_dato_valid, np_dato_ready, np_dato_flit
     - in, out, in
     - DAT out

Output flits are registered. Ready means a credit is available and follows the
RSP grant, so a source raises valid without waiting for ready.

shn_link_credit registers lnk_rdy_i, and the link as the port sees it is up
while lnk_rdy_o and that register are both high. Sending, credit return and
the clearing of counters all follow this view, so lnk_rdy_i reaches no output
through logic. np_link_up is set one cycle after this view.

11.2 Ingress
------------

Ingress presents two decoded requests to the tracker, each registered one
stage after the buffer head.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Signals
     - Dir
     - Meaning
   * - ig_gen_valid, ig_gen_ready
     - out, in
     - General request handshake
   * - ig_gen_op, ig_gen_gran, ig_gen_wmask
     - out
     - Opcode, granularity, WORDS-bit mask
   * - ig_gen_laddr, ig_gen_src, ig_gen_txn
     - out
     - LADDR_W line address, requester, txn
   * - ig_gen_amo_op, ig_gen_amo_size
     - out
     - Atomic fields
   * - ig_wb_valid, ig_wb_ready
     - out, in
     - ReqWB handshake
   * - ig_wb_wmask, ig_wb_laddr, ig_wb_src, ig_wb_txn
     - out
     - ReqWB fields
   * - ig_rej_pulse
     - out
     - A request was refused, for CNT_REJ

11.3 Data unit
--------------

The command and result of the data unit are listed below. The opcodes
DOP_READ, DOP_WRITE and DOP_AMO are in shn_data.vh.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Signals
     - Dir
     - Meaning
   * - dp_cmd_valid, dp_cmd_op
     - in
     - Command and opcode
   * - dp_cmd_set, dp_cmd_way
     - in
     - Line location
   * - dp_cmd_wmask, dp_cmd_be, dp_cmd_wdata
     - in
     - Named words, byte enables, data
   * - dp_cmd_own_mask, dp_cmd_owner
     - in
     - Words that become owner-ID words, and the owner
   * - dp_cmd_own_check
     - in
     - Write a word only if its stored owner is dp_cmd_owner (ReqWB)
   * - dp_cmd_amo_op, dp_cmd_amo_size
     - in
     - Atomic
   * - dp_cmd_wpoison
     - in
     - Granules to store poisoned
   * - dp_cmd_tag
     - in
     - Opaque tag returned with the result
   * - dp_room
     - out
     - Every bank queue and the result buffer have room for DP_ROOM_OPS (4)
       more operations. A command may still arrive up to DP_ROOM_LAG (3)
       cycles after the last cycle in which dp_room was high.
   * - dp_res_valid, dp_res_tag
     - out
     - Result and its tag, no backpressure
   * - dp_res_data, dp_res_poison
     - out
     - Corrected contents before the write (old value for AMO), poisoned
       granules
   * - dp_res_own_match
     - out
     - Words written under own_check
   * - dp_res_vote
     - out
     - Voted owner ID per word, all five bits
   * - dp_res_ce, dp_res_ue, dp_res_err_granule, dp_res_syndrome
     - out
     - Error report for the log

11.4 Miss unit
--------------

The miss unit's signals toward the core are listed below. Its AXI4 ports are
those of the slice.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Signals
     - Dir
     - Meaning
   * - ms_fill_valid, ms_fill_trk, ms_fill_laddr
     - in
     - Fill request, always accepted, one per tracker at most
   * - ms_beat_valid, ms_beat_ready
     - out, in
     - Fill beat handshake, in R order
   * - ms_beat_trk, ms_beat_chunk, ms_beat_data
     - out
     - Beat tracker, chunk and data
   * - ms_beat_poison, ms_beat_err, ms_beat_last
     - out
     - RUSER poison, failed beat, last beat
   * - ms_vb_free, ms_vb_free_id, ms_vb_alloc, ms_vb_alloc_laddr
     - out, out, in, in
     - Victim buffer allocation
   * - ms_vb_alloc_entry
     - out
     - Write-pending entry that the allocated buffer's write will use
   * - ms_vbw_valid, ms_vbw_id, ms_vbw_wmask, ms_vbw_data, ms_vbw_poison
     - in
     - Words into a victim buffer
   * - ms_vb_done_valid, ms_vb_done_id, ms_vb_done_write
     - in
     - Release a buffer, with or without a memory write
   * - ms_wpt_laddr, ms_wpt_hit, ms_wpt_free
     - in, out, out
     - Write-pending lookup and release pulse
   * - ms_wpt_done_valid, ms_wpt_done_entry, ms_wpt_done_err
     - out
     - B response of a write-pending entry, marked when it is not OKAY. A
       line operation waits for the entry of its own write.
   * - ms_rerr_valid, ms_rerr_laddr, ms_rerr_resp
     - out
     - Read error event, with the response of the first failing beat
   * - ms_werr_valid, ms_werr_laddr, ms_werr_resp
     - out
     - Write error event

11.5 Register block
-------------------

Each slice drives the per-slice inputs of the register block, packed by
slice, and receives the signals that the register block drives back. Both
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Signals
     - Meaning
   * - ev_hit, ev_miss, ev_rvk, ev_inv, ev_fwd, ev_rej
     - One-cycle event pulses for the counters
   * - init_done
     - Tag walk finished
   * - log_ce_valid, log_ue_valid, log_ecc_laddr, log_ecc_granule,
       log_ecc_syndrome
     - ECC events and their capture fields
   * - log_tpar_valid, log_tpar_set, log_tpar_way
     - Tag parity event
   * - log_axi_valid, log_axi_write, log_axi_resp, log_axi_laddr
     - AXI error event
   * - log_proto_valid, log_proto_client, log_proto_trk
     - Unexpected client answer, or owned words whose vote names no client.
       The client field has five bits, so it holds any voted ID.
   * - log_lost_valid, log_lost_set, log_lost_way, log_lost_dirty,
       log_lost_words, log_lost_owners
     - Way dropped with owned words or dirty data, from shn_llc_maint
   * - log_wbl_valid, log_wbl_client, log_wbl_trk
     - Writeback of lost words, from shn_llc_maint
   * - mt_done, mt_err
     - Maintenance command finished in the slice, with its error bit
   * - rg_s_capable (to the slices)
     - S_CAPABLE register
   * - rg_lost_valid, rg_lost_set, rg_lost_words, rg_lost_owners (to the
       slices)
     - The slice's LOST_INFO, LOST_WORDS and LOST_OWNERS capture, for the
       writeback match
   * - mt_start, mt_action, mt_scope, mt_laddr, mt_set, mt_way (to the
       slices)
     - Start pulse per slice and the command fields (section 9.1)

12 Translation units
====================

Each translation unit is one client on the network (interface
specification, section 2.2). It holds a receive block, a payload sender and
the logic that maps L1 operations onto requests. The common blocks are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - shn_tu_link
     - Receive buffers of FWD_DEPTH, RSP_DEPTH and DAT_DEPTH flits in flops,
       and shn_link_credit for the link-ready levels and the output credit
       counters (four in the MESI unit, which uses the writeback pool, and
       three in the GPU unit, which does not). It also holds the quiesce
       state (open, level dropped, FWD credits withheld) and the quiet
       register, from the unit's own idle and drained conditions.
   * - shn_tu_payload
     - A queue of DataPulls, one entry per outstanding write, answered in
       arrival order with one Payload flit per chunk that holds a named word.
       The head sits in a register in front of the queue, so the head of the
       next cycle is known a cycle ahead.

A response finds its entry without a search. The top bit of txn
(TU_TXN_POOL) selects the pool of entries and the low bits
(TU_TXN_IDX_W) the entry.

shn_mesi_tu holds LINES_IN_FLIGHT request slots and WB_DEPTH writeback
buffers, each with its line data and poison marks in flops. shn_mesi_tu_req
sends their requests in allocation order from one queue per credit pool,
ReqWB first, and shn_mesi_tu_fwd is the forward and Inv engine. A slot
merges the last fill chunk with its stored chunks in the cycle the chunk
arrives, so its line is not in a RAM. At 128-byte lines the slot lines hold
4,160 bits, over the 4,096-bit limit for a flop store.

shn_gpu_tu holds MISS_ENTRIES miss entries for outstanding ReqV,
LOAD_ENTRIES loads waiting on them and WRITE_ENTRIES write entries for
outstanding ReqWT and ReqWT+data. shn_gpu_tu_req queues the requests to send
(MISS_ENTRIES + WRITE_ENTRIES entries). The lines are held in the two RAMs
listed below, and the addresses, masks and IDs of the entries in flops. The
RAMs map to macros under the same rule as those of a slice.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - RAM
     - Ports
     - Shape
   * - Miss lines
     - 1R1W
     - MISS_ENTRIES rows of LINE_BYTES x 8 bits with one write lane per
       chunk, so each fill chunk is written as it arrives. A line is read in
       the cycle its load or fence response is formed.
   * - Write entry lines
     - 1R1W
     - WRITE_ENTRIES rows of LINE_BYTES + LINE_BYTES x 8 bits (byte enables
       and data), written at allocation. The row of the entry that the
       DataPull queue will hold at its head in the next cycle is read one
       cycle ahead, so a new head finds its line read. A write of that entry
       in the read cycle returns the old row, and the head then waits for a
       second read.

With the default eight entries the miss lines hold 4,096 bits at 64-byte
lines, which stay in flops, and 8,192 bits at 128-byte lines. The write
entry lines hold 4,608 and 9,216 bits, so they map to macros at either line
size.

13 Reset and initialization
===========================

shn_rst_sync synchronizes rst_n once in shn_llc, and every unit gets the
synchronized reset. After reset each slice walks its sets, one per cycle,
writing every tag invalid and every sharer and PLRU row zero, then raises
init_done. Only then does its network port raise lnk_rdy_o and return credits.
The translation units take their rst_n as it comes and keep lnk_rdy_o low for
3 cycles after its release, so a short reset of a unit alone still keeps the
level low for the minimum of the link.
Control state is reset. RAM contents and data-path flops are not, and nothing
reads them before it has been written.

14 Budgets
==========

How the design reaches each target is listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - How it is met
   * - 0.85 accepted requests per cycle per slice
     - One pass per cycle through the tag pipeline. Every request of the
       measured mix takes one pass, ReqWB included. Per request the mix needs
       on average 0.71 DAT flits out, 0.86 RSP flits out, 0.43 DAT flits in and
       1.86 of 4 bank slots, because every write is a read-modify-write. 47
       usable trackers allow an average residency of 55 cycles, which covers
       the payload pull round trip.
   * - Read hit within 16 cycles
     - 12 cycles on the hit path of section 3
   * - Zero revocations for disjoint ReqO
     - Ownership and holds are per word
   * - One atomic per 4 cycles to a hot word
     - Atomics to an unowned word of a line without sharers complete in the
       pipeline without holds. S3 and the one-port bank allow one every 2
       cycles, with B3 forwarding each result to the next. The same-client
       rule waits only for issue, so one GPU translation unit reaches the
       rate too.
   * - 23.5 bytes per cycle at 120-cycle latency
     - 47 trackers hold one miss each. The fill read leaves the cycle after T3
       and the response leaves from the fill data, so a miss holds its tracker
       at most 8 cycles beyond the memory latency, and 47 lines of 64 bytes in
       128 cycles is 23.5 bytes per cycle. Victim buffers free on their last W
       beat, so dirty victims do not throttle fills.
   * - 400 MHz on ASAP7
     - The hold lookup runs in T2 and S3 removes the bypass into T2. The
       tracker CAM, the T3 decision, SECDED correction with the owner-ID vote
       and the 64-bit atomic ALU each fit one 2.5 ns stage. The DAT queue
       room and the last fill beat come late from the response unit, so the
       issue logic builds the S2a held vector and the class masks for all
       four cases of the two and selects one at the input of the age order.

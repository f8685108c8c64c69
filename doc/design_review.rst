..
   ============================================================================
   design_review.rst : review findings, fixes and covering tests
   ============================================================================

=============================
Schilthorn LLC design review
=============================

1 Review
========

The plan was reviewed before any design work by reviewers who had no part in
it and got only the requirements and the plan. They worked concrete cases
through it, recomputed its budgets and reported only faults they could show
with a failing case. The plan was then fixed. A second review of the fixed plan
worked the client obligations, fill errors and link reset through again and
found the cases S1 to S5.

Each finding below gives the failing case, its severity, the fix and the test
or run that covers it, with its result on the RTL of this revision. Every
named top-level test is a line of dv/tests/tests.list, or a second name that
the testbench maps onto one. The test results are those of make test COVER=1
in the CI run of this revision, which runs every list line on every build and
every unit testbench. Every main and acc line was also run alone on the RTL
of this revision and passed. The models were run with make model and
make -C model variants on an earlier revision, and were not repeated for the
later rows. The figures of make synth and make pnr are those of the
implementation notes (Schilthorn LLC implementation, section 4).

2 First review
==============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 37 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - MESI clients C1 and C2 share a line and both upgrade. C2's upgrade
       sends Inv to C1, C1's upgrade parks behind C2's hold, and C1 holds the
       Inv until its own response, which never comes. If C1 instead acks at
       once while its ReqS data is in flight, it installs a stale S copy.
     - critical
     - A client never holds an Inv. With a ReqS outstanding it acks at once,
       uses the data for that one access and does not install it. A client
       holds only forwards for words whose ownership it has requested.
     - test_r1_inv_during_upgrade, passes
   * - R2
     - A MESI client writes back all 16 words of a line just after an
       accelerator took word 3 by a forwarded ReqO. T3 sees word 3 owned and
       cannot tell that it is no longer the writer's, so the writeback
       overwrites it. ReqS to an O line has the same blind spot.
     - critical
     - ReqWB clears its named owned bits at T3 and holds them. The merge
       writes only words whose owner ID is the sender, and a commit pass sets
       a word owned by another client owned again. ReqS to an O line holds
       the line and finishes with a commit pass.
     - test_r2_wb_after_forwarded_reqo, passes. The pipeline
       model passes with both ReqWB release paths.
   * - R3
     - Two misses to one set in back-to-back cycles both see invalid way 5
       and both fill into it.
     - critical
     - S3 spaces passes to one set by a cycle, and a miss writes its new tag
       as fill pending into the victim way at T3.
     - test_r3_back_to_back_miss_same_set passes, and the slice
       testbench case written from the model case model_same_set_misses
       passes. The pipeline model passes. It failed with S3 or B1 removed
       in a run before the whole-line and hold-lookup rules were added,
       which was not repeated.
   * - R4
     - A ReqV misses and its victim has word 3 owned by an accelerator. The
       late RvkO answer overwrites word 3 of the fill, or the fill overwrites
       the revoked data before it reaches memory.
     - critical
     - The miss takes a victim buffer at T3. Revoked data merges there, and
       the line buffer receives only the fill.
     - test_r4_revoked_victim_and_fill, passes
   * - R5
     - A CPU writes byte 1 of word 3, then the GPU stores byte 0 of the same
       word. With a word mask only, the GPU unit must send bytes 1 to 3 from a
       stale copy.
     - critical
     - DAT payloads carry byte enables and ReqWT writes only enabled bytes.
       Coherence stays per word.
     - test_r5_gpu_byte_store, passes
   * - R6
     - A MESI client owns many lines and the GPU stores to one word of each.
       The stores fill the REQ buffer, the client must write back the rest of
       each line with ReqWB, has no credit, fills its writeback buffers and
       stops taking forwards.
     - critical
     - REQ has a separate credit pool for ReqWB, backed by its own input
       buffer and the reserved tracker.
     - test_r6_wb_credit_starvation, passes
   * - R7
     - An accelerator's ReqO waits behind a hold, the owner-ID granule of
       that word reads a double error, and the RvkO broadcast reaches the
       accelerator, which holds it until its RspO.
     - critical
     - The owner ID is stored five times in its word and read by majority
       vote, and the broadcast is removed.
     - test_r7_owner_id_double_error, passes
   * - R8
     - A GPU ReqWT to word 4 is acknowledged, the victim read finds a double
       error in words 4 and 5, and memory keeps the old value without poison,
       which a later ReqV returns as good data.
     - critical
     - The granule is written with its WUSER poison bit, memory returns it on
       RUSER, and the array stores poison as a reserved check pattern.
     - test_r8_victim_double_error_poison, passes
   * - R9
     - A MESI GetM becomes ReqO+data, its fill returns SLVERR, and the
       poisoned RspO+data still grants ownership. An accelerator then fills the
       line cleanly and also owns word 0.
     - critical
     - A fill read error answers a waiting ReqV with poisoned data and every
       other waiting request with RspErr ERR_FILL, and installs nothing.
     - test_r9_fill_error_no_grant, passes
   * - R10
     - With all seven request types in equal shares, and ReqWB and ReqS to O
       lines taking a second pass, the tag pipeline needs 1.24 slots per
       request and caps at 0.81 requests per cycle.
     - critical
     - The measured mix keeps each client on its own lines, so ReqS meets no
       owned word and ReqWB takes one pass in the common case.
     - test_target_throughput (also named test_r10_throughput_mix) and the
       slice testbench's throughput run, both pass in make test
   * - R11
     - Victim buffers held until the write response, about 124 cycles each,
       limit dirty evictions to about 2 bytes per cycle.
     - critical
     - A victim buffer frees on its last W beat, and a write-pending table
       serves the miss-waits-for-writeback check.
     - test_r11_dirty_victim_bandwidth, passes with 14.18 victim bytes per
       cycle
   * - R12
     - A miss holds its tracker for the memory latency plus about 15 cycles
       and one tracker is reserved, so the bandwidth is 22.3, not 25.6,
       bytes per cycle.
     - major
     - The fill read leaves the cycle after T3 and the response leaves from
       the fill data, bounding the overhead at 8 cycles for 23.5 bytes per
       cycle. The test requires 23.5 and reports the figure.
     - test_target_membw (also named test_r12_miss_bandwidth), passes with
       23.59 bytes per cycle
   * - R13
     - The hold CAM, the T3 decision, the RAM writes and a bypass into T2
       were in series, about 3.7 ns against a 2.5 ns cycle.
     - critical
     - The hold lookup moves to T2, and S3 replaces the bypass into T2 with a
       one-cycle gap between passes to one set.
     - make synth, the whole slice with paths between units at 400 MHz,
       meets before placement with +150.0 ps and none of 139,466 endpoints
       failing
   * - R14
     - The GPU unit sends every atomic under one client ID, and the
       same-client rule waited for the older atomic to pass T3, exactly 4
       cycles per atomic with no margin.
     - major
     - A same-client request waits only for the older one's issue, so one
       atomic per word can complete every 2 cycles. The bound for a MESI
       client that re-reads the word in S between atomics is stated.
     - test_r14_hot_atomic_one_client, passes with 3.74 cycles per atomic

Two minor findings were also taken into the plan. The line buffer is banked by
chunk, so an install moves a whole line in one cycle and an AXI beat and a DAT
flit can land together. The tracker residency figure counts 47 usable
trackers.

3 Second review
===============

The findings of the second review are listed below. Each fix is part of the
interface specification.

.. list-table::
   :header-rows: 1
   :widths: 5 37 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A client holding line L in S writes word 3 with ReqWT. The home sends
       Inv to the other sharers, not to the writer, and clears the sharer
       vector. The writer keeps its S copy, and when another client later
       writes word 5 no Inv reaches it, so it reads stale data.
     - critical
     - Before it sends ReqWT, ReqWT+data, or a ReqO or ReqO+data that names
       part of a line, a client drops its S copy of the line and does not
       install the data of an earlier outstanding ReqS of it.
     - test_s1_stale_s_after_sharer_write, passes. The message
       model passes. It found a stale S copy with the rule removed in a run
       before the whole-line and hold-lookup rules were added, which was not
       repeated.
   * - S2
     - Client C owns word 3 and sends ReqWB with value A. A forwarded ReqO
       moves the word to another client, and C answers from its writeback
       copy. C then takes the word back with ReqO+data and writes value B.
       The delayed ReqWB finds the word owned by C and writes A over B.
     - critical
     - After it sends ReqWB a client sends no other request naming any of
       its words until RspWB arrives.
     - test_s2_delayed_wb_after_regain, passes
   * - S3
     - A GPU load misses in the L1 and sends ReqV. An acquire then completes
       and invalidates the L1. The ReqV response arrives afterwards and
       installs a value older than the acquire, which later loads hit.
     - critical
     - A ReqV outstanding when an acquire invalidates the L1 serves its load
       and is not installed (l1_rsp_install low).
     - test_s3_gpu_load_across_acquire, passes
   * - S4
     - A ReqO+data misses and is answered from the first fill beat, which
       grants ownership. The second beat returns SLVERR, so nothing can be
       installed while the requester already owns the words.
     - critical
     - Only ReqV is answered before the last fill beat. Every other miss is
       answered after every beat has arrived without an error, and otherwise
       gets RspErr ERR_FILL.
     - test_s4_fill_error_later_beat, passes
   * - S5
     - A client end of a link is reset while the slice stays up. The slice
       keeps counting credits for buffers that the reset emptied, while the
       client, after its reset, is owed credits that the slice never returns
       again, so one direction overflows and the other hangs.
     - critical
     - Each end drives a link-ready level. A sender clears its counters while
       either level is low, and a receiver returns credits only while both
       are high, starting with one per free entry after both rise.
     - test_s5_one_sided_link_reset, passes

4 Later changes
===============

The findings below came after the design was built. L1 came from a long
random run and changes the home's forwarding rule. L2 to L4 change the MESI
translation unit's L1 port and the rule for a refused ReqWB. Each fix was
worked through against the requirements and the specification in the same
way.

.. list-table::
   :header-rows: 1
   :widths: 5 37 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A MESI client owns a whole line. Accelerators take single words of it
       with ReqO, and each forward leaves the MESI unit writing back the
       rest of the line with ReqWB. A ReqWB can wait for forwards sent after
       any number of such takes, so once more than FWD_DEPTH + HOLD_DEPTH
       of them wait the unit holds the FWD channel and the block deadlocks.
     - critical
     - The home never takes part of a line-granular owner's words. A write
       or ReqO that names only some of them sends RvkO for all of them and
       holds the line, and the request is served from the home.
     - test_random on the main build, seeds 21 to 24 with 2,000 operations,
       pass when run alone. test_line_take_parks passes, and on a copy of
       the RTL whose take does not hold the line (line_take left out of
       line_act in shn_llc_tp_t3.v) it stops on the hold-exclusivity
       assertion. The model variants pipe_line_words and msg_line_words,
       which drop the line hold, fail as they must.
   * - L2
     - A MESI L1 installs a line with a poisoned granule and later writes it
       back with PutM or gives it up in a snoop answer. The L1 port has no
       poison bit, so the Payload or FwdData carries the granule as good
       data, the home clears its poison and memory later returns the bad
       data as good.
     - critical
     - Poison per granule on the L1 port (l1_rsp_poison, l1_req_poison,
       l1_sna_poison), copied into the Payload and FwdData flits, a forward
       answered from the writeback copy included. Client rule 14 makes
       every owner return the mark.
     - tb_mesi_tu poisoned fill, PutM, snoop answer and writeback copy
       cases
   * - L3
     - The ReqWB of a PutM meets a tag parity error and is answered RspErr.
       The home performed nothing and still records the MESI client as
       owner, while the L1 has dropped the line. A later forward finds
       nothing, and the data of the line is lost.
     - critical
     - A refused ReqWB changes nothing at the home (section 8.6). The MESI
       unit hands the line back to the L1 in M unless a forward took it from
       the writeback copy first, and an accelerator keeps the words that it
       still owns (client rule 15).
     - tb_mesi_tu refused PutM cases, plain and crossed by each forward
   * - L4
     - After L1 the MESI unit's partial-take logic (remainder ReqWB,
       writeback buffer claim, held TAKEs) can be reached only from its unit
       testbench, and it keeps the unit's limit of FWD_DEPTH + HOLD_DEPTH
       waiting takes.
     - minor
     - The logic and HOLD_DEPTH are removed. A ReqO, ReqO+data, RvkO or ReqS
       that names part of the line is a malformed forward, answered NotOwner
       with mtu_proto_err set and asserted in the unit's checker. Every
       client behind shn_mesi_tu must have its LINE_OWNERS bit set, which
       the integrator does (P2).
     - tb_mesi_tu malformed-forward cases

5 Code review
=============

The findings below came from code review, seed sweeps, model runs and
synthesis and layout runs after the RTL was written, and each changed the
RTL. They are listed in the order
in which they were fixed. C35 and C36 came from a review of issue rule S2a
and of the NotOwner and Inv answer rules of section 8.3 of the interface
specification, against that specification and the architecture only. Both
were settled in the specification, and the RTL was not changed.

.. list-table::
   :header-rows: 1
   :widths: 5 37 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - An atomic on a word owned elsewhere computes on the array value, not
       the revoked one. An answer reaches a tracker that waits for none. A
       parked request waits on a younger parked one (model case
       model_park_cycle). A ReqWB releases its hold while a request that
       found it moves from T2 to T3, which then parks on a free tracker
       (model case model_release_in_flight).
     - critical
     - The atomic operates on the revoked value, stray answers are dropped
       and logged, a lookup passes over younger park holds, and a release
       also clears the vector entering T3.
     - Slice testbench directed cases (make -C dv/unit/slice run), passes
       in both of its builds
   * - C2
     - A read of stored poison counts as a correctable error, an error in a
       granule that a write fully overwrites is reported, and an atomic with
       a poisoned operand writes a good result.
     - major
     - Stored poison counts as uncorrectable, a fully overwritten granule is
       not checked, and the atomic result is poisoned.
     - Data unit testbench (make -C dv/unit/data run), passes
   * - C3
     - A replayed atomic counts twice in CNT_HIT and CNT_MISS.
     - minor
     - A replay is not counted again. The slice testbench checks hits plus
       misses against the commit reports.
     - Slice testbench, passes in both of its builds
   * - C4
     - A ReqS to a line partly owned by one S-capable client is forwarded
       as ReqS. The owner may keep S while other words of its copy are
       stale.
     - critical
     - A forwarded ReqS goes only to the single owner of every word of the
       line. Otherwise every owner gets RvkO.
     - test_home_actions (row "ReqS O partly owned"), passes
   * - C5
     - A slice output presents a FWD, RSP or DAT flit, finds no credit and
       changes the flit before it is taken, so another message leaves than
       the one presented.
     - critical
     - A waiting flit is held until it is taken, and the network-port
       checker asserts it in every top-level test.
     - test_maint_walk_random seeds 6, 7, 54 and 67, pass
   * - C6
     - The MESI translation unit keeps the FWD credit of a partial take that
       waits for a writeback buffer, and the FWD channel stops.
     - critical
     - First fixed by returning the credit of up to HOLD_DEPTH such takes as
       they parked. L4 then removed partial takes and HOLD_DEPTH, so no
       forward waits in the unit for a writeback buffer.
     - MESI unit testbench (make -C dv/unit/mesi_tu run, seeds 1 to 3 with
       64- and 128-byte lines) and test_r6_wb_credit_starvation, pass
   * - C7
     - A ReqWB that names a word now owned by another client sets the line
       dirty without writing it, so a clean line is written back.
     - minor
     - A ReqWB that finds none of its named words owned leaves dirty as it
       is. One that names an owned word sets dirty in its single pass, so a
       stale ReqWB whose words are all owned elsewhere still leaves a clean
       line dirty, at the cost of one memory write that was not needed. A
       commit pass that set dirty only for written words took a second pass
       for every ReqWB and cost the throughput margin of R10, so it was
       dropped (section 6.2 of the specification).
     - test_wb_dirty_only_written (ReqWB of unowned words, and a ReqWB that
       crossed a clean's RvkO), passes
   * - C8
     - An atomic or ReqWT parks on the words of an atomic that kept its
       hold after its revocation, and the atomic's replay waits for it. Neither
       completes.
     - critical
     - The replay of an atomic or clean that kept its hold acts ahead of the
       requests parked on its words.
     - test_race_amo_parked (main build, two seeds), pass
   * - C9
     - An atomic that parks after its revocation commit and an older ReqWB
       parked behind it wait for each other (test_random seed 1 and
       test_s5_one_sided_link_reset hung).
     - critical
     - A hold lookup ignores the park hold of a tracker whose dependency
       vector names the looker.
     - test_random seed 1, test_s5_one_sided_link_reset and
       test_maint_vb_park, pass. On a copy of the RTL without the rule
       (t2_waits left out in shn_llc_trk_hold.v) test_maint_vb_park stops
       on the tracker completion assertion after 20,000 cycles. The model
       run pipe_replay_looks passes, and the variant pipe_look_all fails as
       it must.
   * - C10
     - A clean whose writeback pass parks for a victim buffer after its
       revocation keeps only a park hold, and an older request acts on the
       line while the clean holds it.
     - critical
     - The clean's hold stays a full hold until its B response.
     - test_maint_vb_park, passes. The variants pipe_park_release and
       msg_park_release fail as they must.
   * - C11
     - The install pass issues on a last fill beat announced as taken while
       a queued DAT flit keeps the beat from being taken in that cycle.
     - critical
     - The announcement waits while a queued flit waits, and the core
       checker asserts that an announced last beat is taken.
     - The core checker in every top-level test, with test_random seeds 21
       to 24, pass

   * - C12
     - The same port inputs give other outputs when the simulator evaluates
       processes in another order (acc build against acc_alt, first at
       cycle 131 of test_random seed 4). Replay readiness read the hold of
       every tracker inside the loop that computes those holds, so it saw
       entries not yet updated in that evaluation. Synthesis gives the
       intended logic, so simulation and the netlist could differ.
     - major
     - Replay readiness has its own combinational block after the holds.
     - acc and acc_alt give identical port traces and commit order for
       test_random seeds 2 to 5 and test_maint_walk_random seed 20; the
       acc_alt lines of make test pass
   * - C13
     - A NotOwner answer to a forward or RvkO is not logged in PROTO_INFO and
       leaves IRQ_PROTO_ERR clear, while an answer of the wrong kind, which
       section 8.3 of the specification says is not logged, is logged.
     - minor
     - The owner engine logs NotOwner to a forward or RvkO and dropped
       flits only.
     - test_notowner_log (main and acc), passes
   * - C14
     - An invalidate by set and way that rewrites a way failing tag parity
       drops its owned words and dirty data without an RvkO, because the
       line address is lost. Nothing records which words were owned or by
       whom, and a MESI L1 given its line back in M after a refused PutM
       still believes it owns them.
     - major
     - The rewriting pass reads the way from the data array first and
       logs slice, set, way, owned mask, owner vector and dirty bit
       (LOST_INFO, LOST_WORDS, LOST_OWNERS, LOST_CNT, IRQ_OWN_LOST). A later
       ReqWB of those words by a named owner writes nothing and is logged in
       PROTO_INFO (section 8.7 of the specification).
     - test_lost_owner_setway (main and acc), register and slice testbench
       cases, pass
   * - C15
     - A ReqWB that finds its line absent is reported on the commit report
       but counted in neither CNT_HIT nor CNT_MISS, so the two no longer add
       up to the reports.
     - minor
     - It counts as a miss.
     - Slice testbench case of the lost-ownership log, passes
   * - C16
     - The throughput testbenches gave ReqWB about twice the share of every
       other type, so the figure was not measured with the mix of section 13
       of the specification.
     - major
     - Each client issues the type furthest behind its share among those it
       can issue, and the run fails when a share is more than 10% off.
     - test_target_throughput (main and acc) and the slice perf runs with
       and without sharers, pass at 1.000 requests per cycle
   * - C17
     - At 128-byte lines the response builder's DAT queue (8,752 bits), the
       GPU unit's miss lines (8,192 bits) and its write entry lines with
       their byte enables (9,216 bits) are flop stores above the 4,096-bit
       limit.
     - major
     - All three are held in shn_ram_1r1w. A push into an empty DAT queue
       goes to a head register, so the RAM read adds no cycle.
     - shn_llc_resp_chk in every top-level test, the GPU unit testbench,
       make -C syn tilers, the store list of syn/stores.sh, pass
   * - C18
     - The input delays of a laid-out unit were counted from its first clock
       sink by name, which makes the hold check optimistic when that sink
       arrives late.
     - major
     - Every sink of the slice is held to a 50 ps skew budget, the delays
       are widened by it and counted from the latest sink, and pnr_check.tcl
       fails a unit whose own spread exceeds the budget.
     - make pnr (implementation notes, section 4.2). pnr_check.tcl passes
       shn_llc_ingress (18.2 ps spread), shn_llc_maint (22.7 ps) and
       shn_llc_merge, and fails shn_llc_shr on its 57.4 ps spread at the slow corner.
   * - C19
     - Unit inputs of the sharer directory, the line buffer and the tag
       pipeline reached RAM macro pins through logic only, so the unit
       layouts met hold problems that no slice has.
     - major
     - Each unit registers its RAM inputs, and a read in the cycle a write
       lands takes the written value from a bypass.
     - Shadow-array checkers of the three units in every top-level test
       and the line buffer testbench, pass. In make pnr shn_llc_shr is
       routed with no violation and positive setup and hold slack at both
       corners, but its clock spread of 57.4 ps exceeds the 50 ps budget.
       That run used the RTL before C25. The shn_llc_lbuf run was stopped
       in detailed routing.
   * - C20
     - A clean or invalidate by address of a line that a miss is evicting is
       done before the miss completes, even before the victim write leaves
       the slice, because the miss released its victim hold once the victim
       data reached the victim buffer, and an absent line was completed
       without a look at the write-pending table.
     - critical
     - The victim hold lasts until the miss completes, and a line operation
       parks on a write-pending entry of its line whether the line is
       present or not.
     - test_maint_wp_park (main and acc), passes
   * - C21
     - A FwdData that lacks a named word, or a FwdAck or InvAck to a
       forward, was taken as giving the word up: the word and its granule
       were poisoned, a forwarded ReqV took a commit pass and the owner lost
       the word, against section 8.3 of the specification.
     - major
     - Such an answer counts as the expected one. Ownership and sharers
       change as for it, nothing is logged, and only a maintenance line
       operation poisons the words no answer carried (10.5.1). A victim's
       data-array read fills its owned words too, so the line written to
       memory is whole.
     - test_fwd_data_short (main and acc), slice testbench cases 25 and 46,
       pass
   * - C22
     - LOST_OWNERS named a client for a voted owner ID of 2^CLIENT_W or more,
       because the vote was cut to CLIENT_W bits before the maintenance
       sequencer read it.
     - minor
     - The result store keeps the full five-bit vote, and the sequencer sets
       no bit for an ID of NUM_CLIENTS or more. The result buffer keeps its
       seven macros per bank.
     - test_lost_owner_setway (main and acc), data unit testbench, pass
   * - C23
     - The completion bound of section 6.6 did not count the cycles a
       running maintenance command forces, so a ready pass could wait longer
       than T_PASS_L.
     - minor
     - The specification counts them (F_MNT), and the issue stage's wait
       bound and the spacing of forced cycles are proved.
     - make formal (shn_llc_trk_iss, task wait), passes
   * - C24
     - The registered RAM write with its late-write bypass was written three
       times (sharer directory, line buffer chunk banks and atomic operand
       bank), and the victim buffer's RAM write pins were fed from unit
       inputs through logic.
     - minor
     - One wrapper, shn_ram_1r1w_lw, with a lane mask serves all four
       stores.
     - dv/unit/lbuf, dv/unit/miss, the shadow-array checkers in every
       top-level test, make formal (shn_llc_shr, shn_llc_vbuf), pass
   * - C25
     - After C24 the wrapper also registered the write mask of a store with
       one lane, and that one flop drove every mask pin of the sharer and
       atomic operand macros. make synth failed with -83,088.4 ps on 2,309
       endpoints.
     - major
     - A write with no lane set is dropped at the register, and a store
       with one lane ties its mask pins.
     - make synth, the slice meets 400 MHz with +150.0 ps (R13).
       dv/unit/lbuf and the shadow-array checkers in every top-level test,
       pass
   * - C26
     - An owned word whose vote gave an ID of NUM_CLIENTS or more was
       forwarded to the ID cut to CLIENT_W bits, so a wrong client got the
       forward, or with NUM_CLIENTS not a power of two no client did and the
       tracker waited for its answer forever.
     - major
     - The owner engine keeps the whole vote, sends nothing for such words
       and passes the tracker a NotOwner answer for them in the cycle it
       counts them as sent. They are poisoned and logged in PROTO_INFO with
       the voted ID (section 8.4 of the specification).
     - test_fwd_vote_void (main and acc), make formal (shn_llc_owner), pass
   * - C27
     - After the fix of C21, a word that a FwdData left out, or that a FwdAck
       or InvAck to a forward that needed data stood for, took its data from
       what the tracker's line buffer still held, a word of an earlier
       request and possibly of another line. The response returned it, and
       the commit pass stored it, unpoisoned. An eviction wrote back the
       owner-ID word of the data-array read, unpoisoned.
     - major
     - The granule of every such word is poisoned in the response and where
       the commit pass or the eviction writes it (section 8.3). An eviction
       writes the word as zero. Ownership, sharers and logging stay as in
       C21.
     - test_fwd_data_short (main and acc), slice testbench cases 25 and 46,
       pass
   * - C28
     - Requests parked at T3 for owner-engine or Inv room were all woken by
       every hold release or finished job, replayed ahead of new requests
       and parked again. In test_tu_fwd_inv_fairness a new request lost 139
       cycles as an issue candidate against the 96 of section 6.6.
     - major
     - A finished job of a kind wakes only the oldest sleeper of that kind,
       the freed room is kept for it, and a sleeper is woken whenever room is
       free and no woken waiter of that kind is live. The issue stage checks
       the lost cycles of every wait against 2 x (NUM_TRACKERS + F_MNT).
     - test_tu_fwd_inv_fairness (17 cycles at most) and a_wait_total in every
       top-level test, make formal (shn_llc_trk_iss, shn_llc_tp), pass
   * - C29
     - Both translation units sent InvAck with the forward's word mask, where
       section 4.4 says the wmask of an InvAck is zero.
     - minor
     - The units send zero, and the top-level reference model and both unit
       testbenches check it.
     - dv/unit/gpu_tu, dv/unit/mesi_tu and every top-level test with a MESI
       or GPU client, pass
   * - C30
     - The owner engine and response builder took the fields of every
       tracker as flat buses (12,406 and 8,139 ports at 48 trackers and 32
       clients) and selected one entry by an index they already held, so the
       slice carried some 15,000 wires where a few hundred carry
       information.
     - minor
     - The tracker has one read port per index and selects the entry
       itself, with the same timing. The owner engine has 1,510 ports and
       the response builder 2,924.
     - make synth (+69.5 ps at 400 MHz), make pnr (shn_llc_owner at 30 %
       utilization), test_target_latency and test_target_throughput on main
       and acc, pass
   * - C31
     - A granule that an owner's FwdData marked poisoned stayed poisoned
       when the ReqWT that revoked it wrote it whole, and a word that an
       answer left out was returned and stored with whatever the tracker's
       line buffer held, possibly a word of another line.
     - major
     - A whole write with good data clears answer poison (section 8.4), and
       the words an answer can leave out are zeroed in the line buffer
       before any answer arrives, so they read as zeros under the poison.
       Words whose owner-ID vote names no client are written to the victim
       buffer as zeros.
     - test_fwd_poison_whole_write, test_fwd_short_zero,
       test_fwd_notowner_commit (main and acc), test_vote_void_evict_maint
       (main and clients6), slice testbench case 48, pass
   * - C32
     - No build had a client count that is not a power of two, so a client
       ID field wider than the count was never exercised.
     - minor
     - The clients6 build (6 clients, 3 slices, 8 ways, 12 trackers) runs
       the random, maintenance walk and vote tests.
     - the four clients6 lines of the test list, pass
   * - C33
     - At 128-byte lines the victim buffer RAM read enable came from the AXI
       W-channel ready through logic.
     - minor
     - Beats are read ahead into a two-register prefetch pair, so the read
       enable depends on registers only, and WVALID stays up from the first
       beat of a burst to the last.
     - dv/unit/miss (w_stream in four configurations), the W lines of the
       test list on main, acc and big, test_target_membw (23.59 bytes per
       cycle), pass
   * - C34
     - Every miss parked for a victim buffer was woken by any free buffer.
       All of them replayed ahead of a new request at every freed buffer,
       and with W at half rate one tracker waited 129 cycles against the
       issue bound of 128.
     - major
     - Victim buffer waiters wake one per freed buffer, oldest first, with
       the buffer kept for the woken one, as the owner-engine and Inv room
       waiters do.
     - acc test_r11_dirty_victim_bandwidth +axi_w_toggle=1 (longest wait 51
       cycles), a_wait_total in every test, pass
   * - C35
     - Rule S2a does not say whether a pass that S1, S3 or DAT queue room
       blocks is ready. If it is not, a waiting pass stops being ready in the
       cycle after each pass to its set. A new ReqV X to set s waits while two
       misses of set s sleep on an unheld victim way, which any hold release in
       the slice wakes. Each replay of a miss leaves X blocked by S3 in the
       next cycle, so the S2a hold on that miss ends, and both misses pass X
       again at the next release in another set. The count of one pass of every
       other tracker fails, and the wait of X is bounded by the releases
       elsewhere, not by T_PASS_L. If a blocked pass stays ready, the tracker
       whose wait began first can be the blocked one. When a commit pass to its
       set has just issued and every other ready tracker is held, no pass
       issues in that cycle, against the claim that issue never stalls on this
       rule. While it waits for DAT queue room in a DAT credit stall, a ReqO
       that issued its request pass during that wait cannot issue its commit
       pass, which needs no DAT entry, and no term of T_PASS_L covers the
       delay.
     - major
     - Section 6.6 of the interface specification now defines readiness as
       the RTL has it. S1 and S3 do not end readiness, so a request that S3
       blocks after each replay keeps its hold on the misses that passed it,
       and they cannot pass it again until it issues. Issue can idle when
       every unheld ready tracker is blocked by S3, and that cycle falls
       within the two counted for the pass ahead. A pass that needs a DAT
       entry is not ready while none is free, so a ReqO commit pass is not
       held behind a ReqV in a DAT credit stall, and the wait of the ReqV
       starts again when an entry frees. A replay that takes the last DAT
       entry and parks returns it at T3, so the ReqV can lose the entry to
       the same replay in each of its waits. The specification bounds that
       delay by the replay's own wait, not by T_PASS_L. A wait loses at most
       2 x (NUM_TRACKERS - 1 + F_MNT) + 1 cycles, so T_PASS_L (122 at 48
       trackers) and a_wait_total are unchanged. Keeping the S2a row of a
       waiter across spans without a DAT entry, and holding trackers only
       for waiters that have one, would end the repeated loss. It changes
       the issue checker and its proof and was not made.
     - a_first_free, a_once and a_wait_total, which every test runs, cover
       the S3 case and held in the seven runs listed for C36.
       test_dat_room_wait (main, seeds 1 to 3) holds the DAT queue one
       entry short of full, and full, while two misses of a set with every
       way held are woken by releases in another set, and a ReqO to the set
       commits behind a ReqV that waits for DAT room, pass. Which pass takes
       the last entry is not visible at the ports, so the repeated loss
       stays in the README known issues.
   * - C36
     - A ReqO+data miss to word 0 of line L evicts line V, whose word 0 is
       owned by accelerator A, and A answers the RvkO with NotOwner. The
       NotOwner rule of section 8.3 still gives the words of the answer's wmask
       to the requester of a ReqO+data and completes the request with poison in
       any data it returns. Its added sentence then keeps the poison out of the
       line of the miss, so a model written from the section can poison the
       RspO+data of L or leave it clean. Section 8.4 applies the same outcome
       to an eviction that meets an owner-ID vote naming no client, and was not
       changed, so there the response of the miss is poisoned.
     - minor
     - Sections 8.3 and 8.4 give the eviction its own outcome. The victim's
       words become unowned and are poisoned only in the victim buffer and
       on WUSER, and the miss gets the ownership, line state and response
       of an eviction whose answers all carried data. The RTL already did
       this for NotOwner and for void votes. The reference model checks the
       poison of every response, and the eviction cases of the three tests
       now also check that the ReqO+data miss that evicted the line owns its
       word and gets it with the poison that the model holds for its own
       line.
     - test_evict_notowner (main, acc and clients6),
       test_vote_void_evict_maint and test_vote_void_mesi (main and
       clients6), pass

6 Faults found at the ports
===========================

The faults below were found by cases run at the ports of a shipped revision,
after the code review above. Each changed the RTL or the specification, and
each has a test that fails on the RTL before the fix and passes after it.

.. list-table::
   :header-rows: 1
   :widths: 5 37 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A MESI L1 drops an S copy silently, and the home sends its client Inv
       for a write of another client. The unit takes the Inv and is reset
       alone before its InvAck leaves. The reset clears its FWD buffer, no
       InvAck is ever sent, and the writer's request never completes.
     - critical
     - A client reset alone follows the two-phase quiesce of section 11 of
       the specification. The translation units do it on their quiesce input
       and raise quiet when a reset is safe, and a native accelerator keeps
       the same steps (see the review in section 7).
     - test_reset_alone_fwd and test_s5_one_sided_link_reset (main), the
       quiesce cases of tb_mesi_tu and tb_gpu_tu
   * - P2
     - Both shipped builds set every LINE_OWNERS bit, so an accelerator that
       keeps rule 13 of section 7 takes whole lines, and two of them writing
       disjoint words of one line forward or revoke it on every turn.
     - major
     - LINE_OWNERS defaults to zero, and the integrator sets the bit of each
       client behind shn_mesi_tu. The accelerator model keeps rule 13 when
       its bit is set, and the reference model flags a partial ReqO from
       such a client.
     - test_target_norvk (main and acc, acc on the default LINE_OWNERS)
   * - P3
     - Two line-granular owners own half of a fully owned line each. A request
       naming words of one half also revokes the other owner, none of whose
       words it names.
     - minor
     - A line-granular owner gives up its words whole only to a request
       that names one of them (section 6.4).
     - test_unnamed_line_owner_kept (big)
   * - P4
     - A ReqWT, ReqO or ReqO+data miss that writes a granule whole keeps the
       poison of the fill beat in it, so the granule reads poisoned after it
       has been written with good data.
     - major
     - The install pass drops the fill poison of granules that the payload
       enables whole or that the request names whole.
     - test_fill_poison_whole_write (main and acc)
   * - P5
     - A stale ReqWB stores the poison of its payload in granules whose words
       are owned by another client and which it does not write.
     - major
     - The merge stores a write's poison only in a granule in which it changes
       a word.
     - test_stale_wb_poison (main and acc)
   * - P6
     - An APB read of STATUS held through the tag walk returns 0 when PREADY
       completes it after the walk.
     - minor
     - STATUS reads the slices' init-done bits directly.
     - test_status_held_read (main and acc)
   * - P7
     - A forward waiting for a FWD credit changes its opcode when S_CAPABLE
       is written, and the checker a_fwdo_hold fires.
     - minor
     - The owner engine samples the S-capable bit once for each job.
     - test_waiting_fwd_keeps_op (main)
   * - P8
     - The GPU unit sends a CAS payload without byte enables on the compare
       lanes, against section 4.7.
     - major
     - The unit forms the payload byte enables when it takes the access, the
       compare lanes of a CAS included.
     - tb_gpu_tu CAS cases, test_cas_payload_lanes (main)
   * - P9
     - Both translation units act on flits they flag: a misrouted RspErr, a
       DAT flit for a chunk holding no word of the request, an RspO+data for
       a ReqS.
     - major
     - Such flits are dropped and set the unit's protocol error flag
       (section 2.2).
     - tb_gpu_tu and tb_mesi_tu drop cases
   * - P10
     - The translation units were never synthesized or laid out.
     - major
     - make synth, make pnr and make -C syn gls take both units.
     - syn/README.rst section 4

7 Review of the client reset procedure
======================================

The quiesce procedure of fault P1 changes the reset architecture, so its
first plan was reviewed against the requirements and the specification only.
The plan then closed the FWD channel as soon as quiesce rose and refused
every L1 request. The findings and the fixes taken into section 11 of the
specification are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 37 9 31 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - A request of the quiescing client parks at the home behind a line hold
       that waits for an Inv to that same client. The closed FWD channel
       keeps the Inv out, so neither completes.
     - critical
     - Two phases. The FWD channel stays open until nothing of the client is
       outstanding, and only then is it closed.
     - quiesce cases of tb_mesi_tu and tb_gpu_tu with a request outstanding
   * - Q2
     - With one register stage each way, a FWD sent with a credit just
       before the level fell reaches the unit in the cycle its level rises
       again, after a check that found the buffer empty.
     - major
     - quiet rises no earlier than 4 cycles after the level rises again.
     - bound checker of each unit
   * - Q3
     - The last answer flit is still valid when quiet rises, and a reset in
       that cycle drops it.
     - major
     - quiet is registered and rises only after the last answer flit has
       been transferred.
     - bound checker of each unit
   * - Q4
     - A GetM taken just before quiesce installs M, and no PutM can follow
       while every L1 request is refused, so the reset loses the line.
     - major
     - PutM is still taken in the first phase.
     - tb_mesi_tu quiesce cases
   * - Q5
     - The bound of section 6.6 and the network rules of section 3.3 do not
       cover a forward that waits for a quiesced client.
     - major
     - Sections 3.3 and 6.6 state that the network keeps such flits without
       blocking others and that the wait adds to the bound.
     - specification only (README known issues)
   * - Q6
     - A block reset during a client's quiesce leaves stale forwards in the
       network.
     - minor
     - Section 11 requires the network and that client to be reset with the
       block.
     - specification only
   * - Q7
     - A one-cycle reset gives a one-cycle low level, which overfills a
       buffer behind a link register.
     - minor
     - The units hold lnk_rdy_o low for at least 3 cycles after the release.
     - bound checker of each unit

Faridabad-L2 test plan
======================

The block is checked at two levels. The top-level testbench (``dv/tb``)
drives ``fl2_top`` through one L1 model per core, an AXI memory model and an
APB driver. The L1 models keep ACE state for every line they hold, answer
snoops as an L1 would, and check every read beat, every response code and the
ACE holds against a shadow memory of the latest value of each line. At every
step the testbench also compares the L2 tag arrays with the L1 states
(inclusion, owner, single writer) and, at the end of a test, memory with the
shadow memory. Unit testbenches under ``dv/unit`` drive one unit against its
own reference model. Bound checker modules (``rtl/*/*_sva.sv``) assert the
handshakes, FIFOs and invariants of every unit in both kinds of testbench.

A test passing only shows that nothing went wrong in what it did. To show
that the scenario behind each feature actually happened, we put SVA
``cover property`` statements in bound modules next to the checkers
(``rtl/*/*_cov.sv``, listed through ``rtl/fl2_sva.f``). They watch ports and
state that the specification names, such as a miss that evicts a dirty
victim or a CleanShared snoop answered with dirty data by a core that keeps
the line. ``make coverage`` counts them, together with line and branch
coverage of the RTL, over every top-level test.

Top-level tests are named as in the lists under ``dv/tests`` (``case_``
tests replay the files in ``dv/tests/cases``). A bank unit test is written
as ``bank:<name>``, and the other unit testbenches are named by their folder
(``unit ingress`` is ``dv/unit/ingress``). A cover point is written as
``module.label``. The tests named beside it are the ones aimed at its
scenario, and ``make coverage`` checks that every cover point is hit by the
run as a whole, not by each named test.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Group
     - Tests
   * - Random, per transaction
     - ``rand_read_shared``, ``rand_read_unique``, ``rand_clean_unique``,
       ``rand_make_unique``, ``rand_read_nosnoop``, ``rand_write_nosnoop``,
       ``rand_write_back``, ``rand_write_clean``, ``rand_evict``,
       ``rand_clean_shared``, ``rand_clean_invalid``, ``rand_make_invalid``,
       ``rand_unsupported``, ``rand_unsupported_only``,
       ``rand_memory_errors``. Each one favours the request it is named after
       within a mix of the others.
   * - Use case 1 traffic
     - ``uc1_hot``, ``uc1_conflict``, ``uc1_all_types``, ``uc1_backpressure``,
       ``uc1_same_id``, ``uc1_wrap_quick_snoops``, ``uc1_reset``,
       ``uc1_reset_short``, ``uc1_stress``, ``uc1_all_features``. The plusarg ``+requests=N``
       gives any random or use case 1 test N requests per core instead of
       its own count. Each of them stops with a failure at 20,000 cycles plus
       100 per request of a core, unless ``+max_cycles`` sets the limit.
       ``uc1_all_features`` adds to its limit one scrub sweep and 80,000
       cycles for each of its three walks of the whole cache.
   * - Soak (``make soak``, not in CI)
     - every random and use case 1 test on seeds 1 to 20 of both builds, and
       ``uc1_stress``, ``uc1_conflict`` and ``uc1_all_types`` with 5,000
       requests per core on seeds 1 to 5 of both builds. In the long run of
       ``uc1_conflict`` on seed 1 of the small build (``make soak``) each of
       its 48 lines was filled about 50 times.
   * - Directed
     - the tests in ``dv/tests/directed``, ``dv/tests/ecc`` and
       ``dv/tests/reconfig``, and the ``case_`` tests
   * - Performance
     - ``test_hit_latency``, ``test_hit_bandwidth``, ``test_stream_miss``,
       ``test_commit_stall``, ``test_commit_stall_same_traffic``,
       ``test_retire_traffic``, ``test_retire_write_priority``
   * - Bank unit
     - directed tests in ``dv/unit/bank/Makefile`` and the random tests
       ``random``, ``random_narrow``, ``random_private``, ``random_reset``
   * - Other units
     - ``unit array``, ``unit axi``, ``unit bank_smoke``, ``unit errors``,
       ``unit ingress``, ``unit regmap``, ``unit regs``, ``unit secded``,
       ``unit sram``, ``unit victim``

Requests
--------

Every supported request is answered as in the outcome table of the
specification. The random test of each kind checks the data, the response
and the directory state it leaves. The cover points below are taken at the
AR or AW handshake of the block's own ports, decoded as the specification's
tables decode them.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Request
     - Tests
     - Cover points
   * - ReadShared
     - ``rand_read_shared``, ``test_merged_readshared``, ``bank:read_miss_hit``
     - ``fl2_top_cov.cover_read_shared``, ``fl2_top_cov.cover_read_is_shared``,
       ``fl2_bank_decide_cov.cover_read_hit``
   * - ReadUnique
     - ``rand_read_unique``, ``uc1_all_types``
     - ``fl2_top_cov.cover_read_unique``, ``fl2_bank_decide_cov.cover_hit_snoops``
   * - CleanUnique
     - ``rand_clean_unique``, ``test_backinval_vs_cleanunique``,
       ``bank:clean_unique_lost``
     - ``fl2_top_cov.cover_clean_unique``,
       ``fl2_bank_decide_cov.cover_clean_unique_miss``
   * - MakeUnique
     - ``rand_make_unique``, ``test_makeunique_after_evict``,
       ``test_makeunique_discard``
     - ``fl2_top_cov.cover_make_unique``,
       ``fl2_bank_decide_cov.cover_make_unique_miss``
   * - CleanShared
     - ``rand_clean_shared``, ``test_clean_shared_unique``,
       ``bank:clean_shared_owner``
     - ``fl2_top_cov.cover_clean_shared``,
       ``fl2_bank_decide_cov.cover_clean_dirty_hit``,
       ``fl2_bank_decide_cov.cover_clean_step``,
       ``fl2_bank_decide_cov.cover_clean_rewritten``
   * - CleanInvalid
     - ``rand_clean_invalid``, ``bank:clean_after_evict``
     - ``fl2_top_cov.cover_clean_invalid``,
       ``fl2_bank_decide_cov.cover_clean_miss_drain``
   * - MakeInvalid
     - ``rand_make_invalid``, ``case_makeinvalid_discard``
     - ``fl2_top_cov.cover_make_invalid``
   * - ReadNoSnoop
     - ``rand_read_nosnoop``
     - ``fl2_top_cov.cover_read_nosnoop``
   * - WriteNoSnoop
     - ``rand_write_nosnoop``, ``test_nosnoop_fill_writeback``,
       ``bank:write_hit_miss``
     - ``fl2_top_cov.cover_write_nosnoop``,
       ``fl2_bank_decide_cov.cover_write_nosnoop_miss``,
       ``fl2_bank_decide_cov.cover_write_nosnoop_snoops``,
       ``fl2_bank_decide_cov.cover_partial_write_merge``
   * - WriteBack
     - ``rand_write_back``, ``bank:evict_dirty``
     - ``fl2_top_cov.cover_write_back``,
       ``fl2_bank_decide_cov.cover_write_back_not_owner``
   * - WriteClean
     - ``rand_write_clean``, ``test_writeclean_merge``, ``case_writeclean_merge``
     - ``fl2_top_cov.cover_write_clean``
   * - Evict
     - ``rand_evict``, ``case_evict_after_eviction``
     - ``fl2_top_cov.cover_evict``
   * - Unsupported and malformed
     - ``rand_unsupported``, ``rand_unsupported_only``,
       ``test_unsupported_status``, ``unit ingress``
     - ``fl2_top_cov.cover_request_unsupported``,
       ``fl2_ingress_read_cov.cover_read_unsupported``,
       ``fl2_ingress_write_cov.cover_write_unsupported``,
       ``fl2_top_cov.cover_read_slverr``, ``fl2_top_cov.cover_write_slverr``

Per-port flow control and ordering are checked by the L1 models on every
test. The cover points show that the ports ran full, that a WriteBack took the
write buffer and the records kept for its class, that a finished write-back
waited for its B behind older writes of its ID, and that performed
write-backs were counted on the record ahead of them and sent their B after
it.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - Read slots and write buffers full
     - ``uc1_backpressure``, ``uc1_stress``, ``unit ingress``
     - ``fl2_ingress_read_cov.cover_read_slots_full``,
       ``fl2_ingress_write_cov.cover_write_bufs_full``
   * - Records and write buffer kept for WriteBack, WriteClean and Evict
     - ``test_nosnoop_fill_writeback``, ``test_reserved_entry_writeback``,
       ``unit ingress``
     - ``fl2_ingress_write_cov.cover_reserved_buffer``,
       ``fl2_ingress_write_cov.cover_reserved_record``,
       ``fl2_ingress_write_cov.cover_other_share_full``
   * - Performed WriteBack, WriteClean or Evict counted on the record ahead
       of it in its AWID order, its B sent after that record's B, every snoop
       of the core held from the first counted B to its WACK, and the
       WriteBack of a victim taken while more write-backs than records wait
       behind the WriteNoSnoop whose fill or snoop needs it
     - ``unit ingress``, ``test_write_record_hang``,
       ``test_write_record_dirty`` (WriteBacks and WriteCleans),
       ``test_write_record_cross``, ``test_write_record_snoop``,
       ``test_write_record_limit``
     - ``fl2_ingress_write_cov.cover_fold``,
       ``fl2_ingress_write_cov.cover_fold_onto_count``,
       ``fl2_ingress_write_cov.cover_trail_b``,
       ``fl2_ingress_write_cov.cover_trail_waits_ac``,
       ``fl2_ingress_write_cov.cover_snoop_held_all``,
       ``fl2_ingress_write_cov.cover_count_waits_snoop``
   * - Finished WriteBack, WriteClean or Evict whose B waits behind older
       writes of its ID
     - ``unit ingress``, ``uc1_same_id``
     - ``fl2_ingress_write_cov.cover_finished_behind``
   * - Same-ID order
     - ``uc1_same_id``, ``test_same_id_one_way``
     - none, checked by the L1 models

``test_reserved_entry_writeback`` fills the write buffers that core 0 may use
for WriteNoSnoops on one AWID. Core 0 may allocate in one way only, holds line Y of that way
UniqueDirty and a line X of another bank SharedClean, and memory answers reads
after 100 cycles. Core 0 then sends three full-line WriteNoSnoops to other
lines of Y's set and a fourth write, all on AWID 0 and in that order on AW.
The fill for the first WriteNoSnoop evicts Y. As soon as the CleanInvalid of Y
reaches core 0, the core starts a WriteBack of Y and puts it on AW before it
answers IsShared and WasUnique without data. The test has three variants,
chosen with ``+variant=N`` and run on their own in CI:

* Variant 0 sends Evict X as the fourth write. The WriteBack must go on AW
  after all four writes were taken and while the CleanInvalid waits for its
  CR, and it must be taken before any WriteNoSnoop has its B.
* Variant 1 sends an unsupported write instead (AWBAR 01, AWSNOOP 011, no W
  beats). It needs a record but no buffer, so it must be taken while the
  three WriteNoSnoops have no B. The WriteBack of Y is then checked as in
  variant 0, and the unsupported write must be answered SLVERR.
* Variant 2 is variant 0 with a WriteClean of Y instead of the WriteBack.

In every variant each write must have its B within 3,000 cycles of the
CleanInvalid, and every line then reads back from another core as the shadow
memory has it.

``test_write_record_hang`` gives the input of the hang in row J4 of the
design review. Cores 0 and 1 may allocate in one way only, where core 0 holds
line Y UniqueDirty, and core 0 holds seven lines of other sets SharedClean.
Memory answers reads after 100 cycles. Core 0 puts a full-line WriteNoSnoop to
another line of Y's set on AW, followed at once by Evicts of the seven lines,
all on AWID 0. The fill of the WriteNoSnoop evicts Y. Core 0 writes Y back
only when the CleanInvalid of Y reaches it, on AWID 1, and answers IsShared
and WasUnique without data. The test first checks that its event happened.
The CleanInvalid must have come while the WriteNoSnoop and all seven Evicts
had no B, and the WriteBack must have gone on AW while the WriteNoSnoop and at least
``WRITE_RECORDS - OTHER_WRITE_RECORDS`` of the Evicts still had none. The
WriteBack must then be taken within 50 cycles and every write must have its B
within 3,000 cycles, all OKAY. No B of AWID 0 may come before the WriteBack
was taken, and the B of AWID 0 must follow AW order. Every line is then read
by a core that does not hold it and checked against the shadow memory.

``test_write_record_dirty`` repeats the hang with seven lines that core 0
holds UniqueDirty and writes back with WriteBack (``+variant=back``) or
WriteClean (``+variant=clean``) instead of the Evicts. The event check then
asks for at least one of them without a B at the CleanInvalid. Core 0 also
gives every WACK 16 to 24 cycles after its B, and once the WriteNoSnoop has
its B, core 1 stores to the seven lines, so that snoops of them come due
between a B and its WACK. The log gives, for each line, the B and WACK of
core 0's write, when core 1's request was taken and when core 0 was snooped.
With WriteClean, where core 0 keeps its copies, at least one line must have
had core 1's request taken before the WACK and the snoop of core 0 after it.
The port checker fails any AC to the core from a counted B up to its WACK.

``test_write_record_cross`` runs the hang on cores 0 and 1 at once, each in
its own set, where each WriteNoSnoop's fill evicts a line that the other core
holds UniqueDirty. Each WriteBack must go on AW and be taken while its own
core's WriteNoSnoop and write-backs hold the port's records.
``test_write_record_snoop`` does the same without an eviction. Every way is
allowed, and each WriteNoSnoop writes a line that the other core holds
UniqueDirty, so that its CleanInvalid waits for the other core's WriteBack.
All four tests run on both builds in CI.

``test_write_record_limit`` has core 0 hold Y UniqueDirty in its only way,
answer snoops only after 3,000 cycles, and send a WriteNoSnoop that misses in
Y's set and evicts Y. Behind it on AWID 0 come
``WRITE_RECORDS - OTHER_WRITE_RECORDS - 1`` WriteBacks, Evicts and
WriteCleans of lines in other sets, in turn. Once they are all taken and 100
more cycles have passed, core 0 puts a WriteBack of Y on AW, which must be
taken within 50 cycles while exactly ``WRITE_RECORDS - OTHER_WRITE_RECORDS``
writes of core 0 are open. Core 0 then answers the CleanInvalid, and the
writes, B order, snoop answer and lines are checked as in
``test_write_record_hang``.

Snoops
------

The block issues four snoop kinds and takes the answers the specification
allows. We cover every answer class that the L1 rules permit for each kind,
written as IsShared, PassDirty and DataTransfer. WasUnique is left out because
the block does not use it, and the Error bit is always zero. The classes are
the ``fl2_snoop_port_cov`` points below, where ``rs``, ``cs``, ``ci`` and
``mi`` stand for ReadShared, CleanShared, CleanInvalid and MakeInvalid.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Answer
     - Bits
     - Cover points
   * - line dropped, no data
     - 0 0 0
     - ``fl2_snoop_port_cov.cover_rs_invalid``,
       ``fl2_snoop_port_cov.cover_cs_invalid``,
       ``fl2_snoop_port_cov.cover_ci_invalid``,
       ``fl2_snoop_port_cov.cover_mi_invalid``
   * - line kept, no data
     - 1 0 0
     - ``fl2_snoop_port_cov.cover_rs_kept``, ``fl2_snoop_port_cov.cover_cs_kept``
   * - clean data, line dropped
     - 0 0 1
     - ``fl2_snoop_port_cov.cover_rs_clean_data``,
       ``fl2_snoop_port_cov.cover_cs_clean_data``,
       ``fl2_snoop_port_cov.cover_ci_clean_data``
   * - data, line kept
     - 1 0 1
     - ``fl2_snoop_port_cov.cover_rs_kept_data``,
       ``fl2_snoop_port_cov.cover_cs_kept_data``
   * - dirty data, line dropped
     - 0 1 1
     - ``fl2_snoop_port_cov.cover_rs_dirty_data``,
       ``fl2_snoop_port_cov.cover_cs_dirty_data``,
       ``fl2_snoop_port_cov.cover_ci_dirty_data``,
       ``fl2_snoop_port_cov.cover_mi_dirty_data``
   * - dirty data, line kept
     - 1 1 1
     - ``fl2_snoop_port_cov.cover_rs_kept_dirty_data``,
       ``fl2_snoop_port_cov.cover_cs_kept_dirty_data``
   * - data travels with a pending write
     - 1 0 0
     - ``fl2_snoop_port_cov.cover_rs_write_pending``,
       ``fl2_snoop_port_cov.cover_ci_write_pending``,
       ``fl2_snoop_port_cov.cover_mi_write_pending``

Note that a CleanInvalid or MakeInvalid answered with IsShared high is legal
only while the core has a WriteBack or WriteClean of the line pending, so
those two points require it.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - Snoop kinds on AC
     - every random test, ``test_maint_ops`` for CleanShared and MakeInvalid
       from maintenance
     - ``fl2_top_cov.cover_snoop_read_shared``,
       ``fl2_top_cov.cover_snoop_clean_shared``,
       ``fl2_top_cov.cover_snoop_clean_invalid``,
       ``fl2_top_cov.cover_snoop_make_invalid``
   * - Clean owner answers without data
     - ``test_clean_owner_snoop``, ``bank:clean_owner``
     - ``fl2_snoop_port_cov.cover_rs_kept``
   * - Owner keeps UniqueClean after CleanShared
     - ``test_clean_shared_unique``, ``case_clean_owner_isshared``
     - ``fl2_snoop_port_cov.cover_cs_kept_dirty_data``
   * - CD ahead of its CR
     - ``uc1_wrap_quick_snoops``, ``unit ingress``
     - ``fl2_snoop_port_cov.cover_cd_before_cr``
   * - Snoop held back by a RACK or WACK hold
     - ``uc1_hot``, ``unit ingress``
     - ``fl2_snoop_port_cov.cover_snoop_withdrawn``
   * - L1 sends the next transaction of a line only after the RACK or WACK
       of the previous one
     - every random and use case 1 test, which count the requests the L1
       model held for an acknowledge, and the assertion ``sva_rack_first``
       of ``fl2_coherence_sva`` in every test. With the hold taken out of
       the L1 model on commit 6c9e79f, a run of ``uc1_backpressure`` seed 3
       on the small build with the soak plusargs (``+coherence_pick=14``)
       stops on ``sva_rack_first`` in cycle 684, where core 0 sends Evict
       on AW one cycle after the last beat of its ReadShared and before
       the RACK.
     - none, because the wait is made by the L1 model, which has no cover
       points
   * - Unsent read response discarded and the read repeated
     - ``test_makeunique_discard``, ``test_same_id_one_way``,
       ``case_stale_snoop_data``
     - ``fl2_ingress_read_cov.cover_response_discarded``
   * - Write held back until the bank has taken an earlier CR of its core
     - ``unit ingress``, and the assertion ``cr_before_write`` of
       ``fl2_ingress_sva`` in every test
     - none, because the banks take every CR in the cycle after its
       handshake, so only the unit test makes a write wait for one

Requests that meet
------------------

A request that finds its line busy is NACKed back to its port and woken when
the line is released. Writes from the L1s are never NACKed and merge into the
transaction that holds the line. A read behind an older read of its ARID is
not NACKed either. Unless it hits in one pass, it is sent back, parked in its
port and sent again once it is no longer behind.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Situation
     - Tests
     - Cover points
   * - Busy line, NACK and wake-up
     - ``uc1_hot``, ``uc1_conflict``, ``bank:nack_wake``
     - ``fl2_bank_decide_cov.cover_nack_busy_line``,
       ``fl2_bank_cov.cover_wake_up``,
       ``fl2_bank_decide_cov.cover_reservation_taken``
   * - Read slot woken in the cycle of its NACK
     - ``test_refetch_woken_at_nack``, ``unit ingress``
     - ``fl2_ingress_read_cov.cover_woken_at_nack``
   * - ReadShared merged onto a fill
     - ``test_merged_readshared``, ``bank:merge_read_shared``
     - ``fl2_bank_decide_cov.cover_merge_read``
   * - Snoop meets a WriteBack or WriteClean of the line
     - ``test_snoop_vs_writeback``, ``case_snoop_vs_writeback``,
       ``case_backinval_vs_writeback``, ``bank:snoop_write_back``,
       ``bank:evict_crossing_write``
     - ``fl2_bank_decide_cov.cover_write_back_busy_line``,
       ``fl2_bank_decide_cov.cover_write_back_eviction``
   * - Evict meets a busy line
     - ``case_snoop_then_evict``, ``rand_evict``
     - ``fl2_bank_decide_cov.cover_evict_busy_line``
   * - Request to a line being evicted
     - ``test_makeunique_after_evict``, ``case_evict_after_eviction``
     - ``fl2_bank_decide_cov.cover_nack_evicting_line``
   * - No allowed way free in the set
     - ``test_reserved_set_wait``, ``test_fill_error_ways``,
       ``test_way_wait_order``, ``test_way_wait_random``, ``bank:way_wait``
     - ``fl2_bank_decide_cov.cover_way_wait``,
       ``fl2_bank_decide_cov.cover_fill_error_waiter``
   * - Filled line lost before the first beat of its read while the L1
       holds RREADY low
     - ``test_way_wait_random`` with ``+rstall=1``
     - none, because the test only counts such losses at the ports
   * - Ways of a set taken in the order the misses first waited
     - ``bank:way_order``
     - ``fl2_bank_decide_cov.cover_way_turn``,
       ``fl2_bank_decide_cov.cover_way_turn_release``,
       ``fl2_way_queue_cov.cover_way_to_oldest``,
       ``fl2_way_queue_cov.cover_way_turn_wake``
   * - A waiter for a line being evicted keeps no way from a WriteNoSnoop
     - ``bank:way_evict_waiter``
     - ``fl2_way_queue_cov.cover_way_wait_no_keep``,
       ``fl2_way_queue_cov.cover_way_keep_dropped``
   * - A commit opens a way to a waiting miss, which allocates within the
       commit limit
     - ``bank:way_commit_open``
     - ``fl2_way_queue_cov.cover_way_open_wake``
   * - A waiting read sent back for a refetch keeps its place
     - ``bank:way_refetch_place``
     - ``fl2_way_queue_cov.cover_way_settle``
   * - Turned requests woken only when their kept ways change or a way they
       may use is released
     - ``bank:way_turn_wakes``
     - ``fl2_way_queue_cov.cover_way_drop_wake``,
       ``fl2_way_queue_cov.cover_way_release_wake``
   * - A read behind an older read of its ARID answered only as a hit in one
       pass, and otherwise sent back with nothing kept at the bank (a miss,
       a miss with no way, a snoop, a busy line, a fill to merge onto, a line
       being evicted, a line reserved for another port, its own reservation
       released, a tag error, a refetch), parked in its port and sent again
       once it is no longer behind
     - ``bank:read_behind``, ``bank:random_same_id``, ``unit ingress``,
       ``test_behind_livelock``, ``test_behind_random``,
       ``test_behind_miss_fill``, ``case_behind_read_livelock``,
       ``case_behind_read_busy_line``, ``case_behind_read_unique``
     - ``fl2_bank_decide_cov.cover_behind_hit``,
       ``fl2_bank_decide_cov.cover_behind_miss``,
       ``fl2_bank_decide_cov.cover_behind_miss_no_way``,
       ``fl2_bank_decide_cov.cover_behind_snoop``,
       ``fl2_bank_decide_cov.cover_behind_busy_line``,
       ``fl2_bank_decide_cov.cover_behind_merge``,
       ``fl2_bank_decide_cov.cover_behind_evicting_line``,
       ``fl2_bank_decide_cov.cover_behind_reserved_line``,
       ``fl2_bank_decide_cov.cover_behind_reservation_released``,
       ``fl2_bank_decide_cov.cover_behind_tag_error``,
       ``fl2_bank_cov.cover_behind_refetch``,
       ``fl2_ingress_read_cov.cover_parked_sent_again``,
       ``fl2_ingress_cov.cover_req_behind_falls``
   * - A ready response that is not behind holds a snoop of its line until
       the RACK, also when R is held back by the L1
     - ``unit ingress``, ``test_filled_read_held``
     - ``fl2_ingress_cov.cover_snoop_withdrawn_sendable``,
       ``fl2_ingress_read_cov.cover_sendable_in_data``
   * - No MSHR free, woken by the next MSHR to free
     - ``test_mshr_full_wake``, ``uc1_stress``, ``test_stream_miss``
     - ``fl2_bank_decide_cov.cover_nack_no_mshr``,
       ``fl2_bank_cov.cover_mshrs_full``
   * - No write-back entry left for a port request whose WriteBacks wait
       behind it, NACKed and woken once an entry is free
     - ``test_held_request_writeback``, ``bank:held_request_writeback``
     - ``fl2_bank_decide_cov.cover_nack_no_wb``
   * - A clean step with dirty snoop data and no write-back entry, first left
       out of the staging register and then, once loaded, giving it up to
       writes that leave bytes of their lines unwritten and whose ports
       queue WriteBacks behind them
     - ``bank:held_request_staging``
     - none, the test counts the cycles in which the register was given up

``test_way_wait_order`` gives cores 0 and 1 the same single way and has them
read three lines X, Y and Z of one set. Every request is a full-line
ReadShared on ARID 0, snoops are answered within 3 cycles, RACK follows one or
two cycles after the last beat and memory answers after 20 to 60 cycles.
Counted from the first AR, core 0 reads X, Y and Z at cycles 0, 2 and 3, and
core 1 reads Z, Y and X at cycles 3, 6 and 14. Core 0 drops X and Y and reads
them again, with the AR 31 and 16 cycles after the first beat of its first
read of the line, and core 1 drops Z after its read. Each of eight rounds uses
its own set and way and starts after a random number of reads of other sets,
so that the reads land in other read slots. Every read must have its last
beat within 2,000 cycles of its AR handshake. Each round must show more lines
held or wanted in the set than allowed ways, a CleanInvalid of a line while a
read of it is taken and unanswered, and a read whose memory read starts only
after the fill of another line has ended, which is how a way wait shows at
the ports.

``test_way_wait_random`` has every core keep eight ReadShareds in flight on
its own ARID, 80 per core, to 18 to 34 lines of one set. Each read goes to a
line the core has no request for, and the core drops its copy first. With
``+ways=all`` every way is allowed, and with ``+ways=narrow`` each core gets
two to four ways out of four that all cores share. Every read must have its
last beat within 3,000 cycles of its AR handshake. The run must show more
lines in use than allowed ways, a CleanInvalid of a line with a taken read,
and a read answered after a younger read of another core and line, and its
log gives the longest read latency. The specification states a progress bound
only for the formal build, so both limits are the tests' own. For reducing a
failure, ``+read_limit`` changes them, ``+reads`` and ``+gap`` set the reads
per core and the largest gap between them in ``test_way_wait_random``,
``+snoop`` and ``+memory`` change the snoop and memory latencies of both, and
``+again`` changes when ``test_way_wait_order`` reads X and Y again.

With ``+rstall=1`` each L1 also holds RREADY low after 30% of the beats it
takes, for the next 1 to 12 cycles in which a beat is offered. Neither ACE nor
the L1 obligations of the specification limit this. A ready response that is
not behind keeps its line meanwhile, because a back-invalidation of the line
waits for its RACK. The test therefore only counts, from the ports, the filled
lines lost before the first beat of their read. Such a loss is a CleanInvalid
to a core whose ReadShared of the line was taken before the line's last
memory read ended and has been offered no beat, followed by a new memory read
of the line before that read's first beat. The log gives the losses, those of
reads that were next on their ARID (every older read of the ID having started
its response), and the reads answered after such a back-invalidation without
a new memory read. A loss can only come to a response that was not ready when
the snoop came, so none is required. The run must show at least as many R
beats held back as each core makes reads, and every read is checked against
the shadow memory as in the other runs. The L1 model also fails a snoop of a
line while the first beat of a read of it is offered and waits for RREADY,
because the block cannot take that beat back. CI runs ``+ways=all +rstall=1``
on seed 36 and ``+ways=narrow +rstall=1`` on seed 35, on both builds. The
sweep of both over seeds 1 to 20 has not been rerun on the present block.

``test_behind_livelock`` runs the schedule of ``test_way_wait_order`` with
ReadUniques added, which livelocked reads of one ARID before a read behind an
older read was sent back (row K8 of the design review). In each of six rounds
cores 0 and 1 may allocate in one way only, every read of either core is on
ARID 0, and each core first makes up to ``READ_SLOTS - 1`` reads of other sets,
so that the round starts from other read slots. Counted from the first AR,
core 0 reads X, Y and Z at cycles 0, 2 and 3, and core 1 reads Z, Y and X at
cycles 3, 6 and 14. Then, each timed from the first beat of a response, core 0
drops X and reads it again, core 1 sends ReadUnique Z, and core 0 sends
ReadUnique Y. Core 1 reads Y again a few cycles after it has lost its copy,
and drops the copy itself if no snoop takes it within 40 cycles of the end
of that read.
The first round uses delays of 31, 12, 5 and 5 cycles, and later rounds draw
them. Snoops are answered within 3 cycles and memory answers after 20 to 60.
Every read must have its last beat within 2,000 cycles of its AR handshake.
That limit is the test's own. At most nine waiting requests may take the
way once ahead of a read, at about 100 cycles each, so the limit is about
twice that worst case and half the 4,000 cycles of ``sva_progress``. The run must show a
ReadUnique of a line held SharedClean, a back-invalidation of a line with a
taken read, and, at each core, a read that waited for the way with a younger
read of its ARID behind it. Such a wait counts once the oldest unstarted read
of the ARID has had, for 16 cycles in a row, a line that is neither in the L2
nor being read from memory while every way its core may use holds another
line.

``test_behind_random`` stresses one set while the L1s hold back 20% of the R
beats for up to 12 cycles, keep RREADY, BREADY and ACREADY high 85%, 80% and
80% of the time, and answer snoops within 6 cycles. With ``+mode=mix`` every
core may use the same two to four ways and sends 120 requests of the random
mix to three to eight lines, on one to six IDs of its own. The mix has every
supported kind, and half the upgrades of a SharedClean copy are sent as
ReadUnique. With
``+mode=reads`` every way is allowed and each core keeps four to eleven
ReadShareds in flight on its own ARID, 80 per core, to 18 to 33 lines,
dropping its copy before each read. Every read must have its last beat within
3,000 cycles of its AR handshake, a limit of the test's own, and the log gives
the longest and the median wait. The run must show a read that waited for a
way with a younger read of its ARID behind it, counted as in
``test_behind_livelock``. CI runs the mix on seeds 8 and 9 of the large build
and seed 1 of the small build, and the reads on seed 1 of both builds. With
the reads on the small build no read waits so for a way, on seeds 1 to 6
alike, so that run fails this check.

``test_filled_read_held`` checks that a ready response held back by R keeps
its line (row K3). In each of four rounds every core may allocate in one way
only. Core 0 reads a line W on ARID 1 with RREADY low, which it keeps low
until 400 cycles after the burst of W is first offered. It then reads X on
ARID 0, which has no older read, and X misses into the way. From the start of X's fill, the other cores keep
missing on three lines each of X's set, one read at a time. Every round must
show a cycle, more than 8 cycles after the fill of X ended, in which X's
response is unsent, X is in the way, and a miss of another core that may use
that way finds every way it may use taken. No snoop of X may reach core 0
from 8 cycles after the fill ended until the first beat of X, X must be read
from memory exactly once while core 0 reads it, and its first beat must come
within 16 cycles of RREADY rising. The 8 cycles leave room for a snoop
announced before the response reached its slot, which may still discard it.

``test_behind_miss_fill`` checks that a miss behind an older read of its
ARID is not fetched before that read starts its response. In each of six
rounds cores 0 and 1 may allocate only in the same two ways, and core 1 keeps
two misses in flight to four lines of one set. Core 0 sends a miss A in
another set, whose memory read takes 100 cycles, and then a miss B in the
set, both on ARID 0. Every round must show B taken before A offered its first
beat, and a read of core 1 to a line missing in the L2 taken and unanswered
while B waited. B must be read from memory, but not before A offered its
first beat, and B's first beat must come after A's last. Every read must have
its last beat within 2,000 cycles of its AR handshake.

The three ``case_behind_read_`` tests replay counterexamples that the
protocol models found before reads behind an older read were sent back. Each
limits every core to way 0 and gives it one ARID. In
``case_behind_read_livelock`` core 1 sends ReadUnique 1 and then ReadShared
0, and core 0 ReadShared 0 and then ReadShared 1. In
``case_behind_read_unique`` both cores send ReadShared 1 and then ReadUnique
0. In ``case_behind_read_busy_line`` core 1's ReadShared 0 misses, and core 0
sends ReadShared 1, which waits for the way, and then ReadShared 0. Because a
read sent back cannot be seen at the ports, these cases use three checks of
the replay. A ``limit`` line fails a read whose last beat comes more than the
given number of cycles after its AR handshake (300 or 400 here, about 100 per
read). A ``behind`` expect requires a read of the line by the core taken
while an older read of its ARID had not offered its first beat, and with
``with=`` also while a read of the line by the named core was open. A
``fetch`` expect requires that memory read the line at least once and only
while a read of it was open and not behind, which shows that no behind read
allocated. The case replays run on seed 1 of both builds.

``test_mshr_full_wake`` holds one MSHR of bank 0 with a snoop that core 1
answers after 1,200 cycles and fills every other MSHR but the one kept for
write-backs with misses. A CleanShared of an L2-dirty line must then be NACKed
onto the held MSHR, be woken on it while it is still busy after another MSHR
has freed, and be answered within 300 cycles of the first fill's answer, before
the snoop ends. The test requires each of these events. A request NACKed in the
very cycle that P2 frees an MSHR is not targeted by any test, because it needs
that alignment to the cycle. ``uc1_stress`` (random traffic) and
``test_stream_miss`` (streaming misses) also reach the NACK.

``bank:way_order`` lets both cores allocate into one way only and has them
read three lines of one set, X, Y and Z from core 0 and Z, Y and X from core
1, and then each line again soon after its read is answered. The port model
keeps each port's read responses in request order, as the ingress does for
one ARID, and marks a read as behind while an older read of its port is
unanswered. The bank answers such a read only as a hit in one pass and
otherwise sends it back, so it never takes the way that the older reads wait
for. Without the order of way waiters the fills of X, Y and Z then undo each
other and reads stop being answered. The reads pause every 800 cycles until
all are answered, and each read must be answered within 1,500 cycles. The
testbench notes when the bank first refuses each request a way and checks at
every allocation of a miss that no request still waiting in the set since
before, and allowed the way, is passed. It requires at least one allocation
made while a younger waiter of the set wanted the same way, and at least one
read sent back as behind.

``bank:read_behind`` holds an older read of core 1 in the port model, so that
core 1's later reads are sent as behind it, and sends such a ReadShared into
each outcome of the bank. A clean hit with no owner must be answered in its
pass. Each of the others must be sent back exactly once: a line that core 0
holds UniqueClean (a snoop), a miss, a busy line, a fill to merge onto, a line
reserved for a waiting read of core 0, a failed clean line (a refetch), a
single-bit tag error, a line being evicted and a miss with no allowed way
free. The waiting read of core 0 is then marked behind when it comes back to
its reservation, and it must be sent back as well. After each send-back the
testbench checks that the read took no MSHR command to allocate or wait, that
no MSHR lists its port as a waiter, a merged port or a holder of a
reservation, that the port waits for no write-back entry and no repeat, that
the read is not in the way queue, and that the line was not snooped. What
must go on without the read is checked too. The owner keeps its copy, the
miss reads nothing from memory, the other port's reservation stays while the
read's own one is given up without a snoop, the failed line is refetched, and
the tag row is corrected but not held for a repeat. Once the older read is let
go every read must be answered without SLVERR, the failed line must be
repaired, and the bank must have sent back exactly ten reads.

``bank:way_wait_line`` shows how a miss that waits for its turn for a way
keeps no place on its line. Cores 0 and 1 may allocate only in one way at
first, and core 1 fills a line there. Core 1 is then moved to another way.
A read of core 0 evicts core 1's line while core 1 takes 200 cycles to answer
the back-invalidation, and a second read of core 0, refused a way meanwhile,
is held back by the test, so that it keeps the way. A third read of core 0, to
line L, must then wait for its turn in the way queue. Meanwhile core 1 reads L
into its own way and drops it, again and again, for up to 600 cycles. Each of
these reads is performed ahead of the waiting miss, and the test requires
more than one of them and that the miss is not woken before the held read
takes the way. Once the held read is let go and allocates, the waiting miss
must be answered within 64 cycles.

``bank:random_same_id`` runs the random traffic of the bank unit test on two
sets, each with half again as many lines as ways, and every port keeps its
read responses in request order. Reads behind an older read of their port are
then answered as hits or sent back and come again once they are no longer
behind. The run must send back at least one read, and its checks are those of
the other random bank tests.

The ingress unit test checks every read request against its own list of
reads on AR: the behind bit must be set exactly while an older read of the
same ID has not presented its first beat. Its bank model answers a behind
read with ``RSP_BEHIND`` where it would otherwise refuse it, and fails a
read that comes back from its parking with the behind or replay bit set. In
the directed case (``test_behind_bit``) the model holds the data of a first
read of one ID and NACKs the line of a second read of that ID until it is
released. The second read must be sent as behind and sent back once, and it
must stay parked until the first read presents its first beat. It must then
be sent again exactly once, without the bit, and be NACKed on its line. In a
second round a read held in the request register must see its bit fall there
once the first burst starts. In the random traffic the model also sends back
behind reads at random. The whole run must show reads sent behind, reads sent
back and a bit falling in the request register, and every parked read must be
sent again exactly once.

``test_sendable_hold`` of the ingress unit test holds the data of a first
read with RREADY low. A second read of the same ID is answered meanwhile, so
it becomes a ready response that is not behind once the first burst starts
and stalls on R. A CleanInvalid of the second read's line is then injected.
It must be announced, and must not reach AC within 40 cycles. After RREADY
rises, with the RACK given 10 cycles after each last beat, the second read
must not have been sent to the bank again, it must return the data from
before the snoop, and the snoop must reach AC after its RACK.

``test_folded_writes`` of the ingress unit test sends ``WRITE_RECORDS + 3``
write-backs on one AWID (fewer in a build with few lines) behind a
WriteNoSnoop whose answer the bank model holds. The first write-back is an
Evict that the model NACKs until the test releases it, and the others are
WriteBacks, WriteCleans and Evicts in turn. Every write must be taken on AW.
The later write-backs must be counted on the Evict, and once the Evict is
released and performed it must be counted, with its count, on the
WriteNoSnoop. A second AWID then sends an Evict, also NACKed until released,
with two write-backs counted on it. No B of the first AWID may come while
the WriteNoSnoop is held. Next an AC is left on the channel with ACREADY low and two more snoops
queue behind it, and the WriteNoSnoop is answered. Its B must go out, and the
counted B must wait until that AC is taken. Once a snoop has been held while
the counted B are sent, the second Evict is released, and it is performed
during that time. The test then checks that every write got one B and one
WACK, each B after the bank had performed its write, that no AC came from the
first counted B of either AWID to the WACK of its last, that the B of the
second Evict waited until a snoop had gone out after the first group's last
WACK, that every write-back was counted and answered with a counted B, and
that every record is free at the end.

A read slot can get its NACK and a wake-up for the same MSHR in one cycle. It
must then take that wake-up and be sent again exactly once. Busy-line traffic
such as ``uc1_hot`` and ``uc1_conflict`` never brings this about. Every read
NACK that P1 decides comes with a P2 command of its own on the MSHR it names
(a wait for the line, a merge, a way or a repeat). The MSHRs wake the waiters
of an MSHR only when P2 retires or releases it, or in a cycle in which P2 has
no command for it, so the wake-up can never come in the NACK's own cycle. Two
read NACKs come without such a command, and both name MSHR 0. One is a read
that finds its clean line failed, which P3 turns into a NACK. The other is a
miss that waits for its turn because the free ways it may use are kept for
older waiters. Either meets a wake-up when its port is woken on MSHR 0 in the
read's P2 cycle, for example for the repeat of an earlier request of the same
port two cycles ahead of it in the pipeline.

``test_refetch_woken_at_nack`` builds that case. One core sends a read that
is repeated on MSHR 0 (for a single-bit tag error or a failed clean line) and,
two cycles later, a read of a failed clean line in another set of the same
bank. The test watches the responses and wake-ups of the banks and requires
the event for both kinds of first read. It checks that every slot woken this
way is sent again exactly once before its next response, that both reads end
with the latest data and that the failed line was refetched. Note that such a
read gets the wake-up of its own repeat a few cycles later, so at the top level
a lost wake-up would only delay it. ``unit ingress`` is where a lost wake-up
shows, because its bank model sends only one. It wakes read slots in the cycle
of their NACK at random, counts them and checks that each is sent again
exactly once.

Victims and memory
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - Miss into an invalid way, a clean victim and a dirty victim
     - ``uc1_conflict``, ``test_dirty_victim_both``, ``bank:evict_dirty``
     - ``fl2_bank_decide_cov.cover_miss_invalid_way``,
       ``fl2_bank_decide_cov.cover_miss_clean_victim``,
       ``fl2_bank_decide_cov.cover_miss_dirty_victim``
   * - Back-invalidation, the requester included
     - ``test_dirty_victim_both``, ``test_same_id_one_way``,
       ``bank:evict_victim_holder``
     - ``fl2_bank_decide_cov.cover_back_invalidation``,
       ``fl2_bank_decide_cov.cover_back_invalidation_requester``
   * - Held and reserved ways left out of the victim choice
     - ``test_victim_reserved_way``, ``bank:victim_reserved``
     - ``fl2_bank_decide_cov.cover_way_wait``
   * - Write-back entries all in use
     - ``test_retire_traffic``, ``uc1_stress``, ``unit axi``
     - ``fl2_bank_cov.cover_write_back_full``
   * - Every write-back entry of a bank held by an eviction that waits for
       a WriteBack its port took after another request to the same bank (a
       read or a WriteNoSnoop at the top level, a CleanShared in the bank
       unit test). The small build keeps its last free MSHR for write-backs,
       so there the top-level test fills the seven MSHRs that requests may
       use and one entry stays free
     - ``test_held_request_writeback``, ``bank:held_request_writeback``
     - none. A read-only probe of the bank counts busy entries, and the test
       requires one per eviction with every victim's CleanInvalid unanswered
       and every WriteBack taken, then every request answered within 2,500
       cycles of the CRs
   * - Request write-backs ahead of the walker's on AW
     - ``test_retire_write_priority``, ``unit axi``, ``unit victim``, and
       the priority assertions of ``fl2_victim_sva`` and
       ``fl2_axi_master_sva`` in every test
     - none. ``test_retire_write_priority`` counts the walker's turns over
       waiting request write-backs at each arbiter and fails without one
       in the banks and one in the master
   * - Memory read and write errors
     - ``test_mem_read_error``, ``test_mem_write_error``,
       ``rand_memory_errors``, ``bank:fill_error``
     - ``fl2_top_cov.cover_mem_read_error``,
       ``fl2_top_cov.cover_mem_write_error``,
       ``fl2_bank_decide_cov.cover_fill_error``

The priority rule of the AXI4 master section is kept or broken at the two
arbiters, where write-backs wait, and the memory port does not show it.
``test_retire_write_priority`` therefore watches the write-back entries of
every bank and the offers of the banks to the master. It retires a fully
dirty way while every core sends CleanShared for its own L2-dirty lines, and
the memory takes an AW in about one cycle of seven and answers B after 20
to 24 cycles. It checks every grant of both arbiters against the rule and
prints, for each arbiter, how often a request write-back passed a waiting
walker write-back and how often the walker's turn came over waiting request
write-backs. With the usual 20 to 60 cycles of latency a bank seldom holds
five request write-backs behind a walker write-back, and on the small build
(seeds 66 and 67) each bank then took that turn at most twice per run.

The rule cannot be judged from the memory port, for two reasons. A bank
grants its next write-back when the master takes the previous one, which can
be many cycles before that one appears on AW, and a CleanShared can spend
several hundred cycles between its port and its bank, holding no write-back
entry all that time. So a walker AW can follow fewer than four request AWs of
its bank while a CleanShared of that bank, taken by its port long before, is
not yet on AW, and still keep the rule. The first table is a case of the
first kind (small build, bank 0), and the second one of the second kind
(small build, bank 1).

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Walker write-back of line ``80020400``, bank 0
   * - 2385, 2452, 2513
     - Ports take CleanShared of ``40018f00``, ``40421480`` and ``40031e00``
   * - 2624
     - The master takes the bank's request write-back of ``4003a300``
   * - 2625 to 2629
     - The three CleanShareds reach bank 0 and get write-back entries
   * - 2628
     - The walker write-back waits and is granted at once, because no
       request write-back of the bank waits
   * - 2629 to 2631
     - The three request write-backs start to wait, behind the walker's
   * - 2634
     - ``4003a300`` on AW
   * - 2670
     - The master takes the walker write-back. Bank 1 offers a walker
       write-back too, so no request write-back waits at the master
   * - 2678
     - Walker AW, after three request AWs of bank 0 since its previous one
   * - 2687, 2695, 2702
     - AWs of ``40421480``, ``40031e00`` and ``40018f00``

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Walker write-back of line ``80018340``, bank 1
   * - 2467, 2530, 2563
     - Ports take CleanShared of ``400256c0``, ``400360c0`` and ``4043e640``
   * - 2615
     - The walker write-back starts to wait
   * - 2648
     - Bank 1 grants another walker write-back (``800142c0``) with no
       request write-back waiting, and clears its count
   * - 2702 to 2720
     - Bank 1 grants three request write-backs past the waiting one
   * - 2731
     - Bank 1 grants the walker write-back, because no request write-back
       of the bank waits
   * - 2741
     - The master takes it, with only walker write-backs offered
   * - 2749
     - Walker AW, after three request AWs of bank 1 since its previous one
   * - 2815, 2816, 2997
     - The three CleanShareds reach bank 1

Array errors
------------

Errors are planted through the SRAM back door of the testbench, so these
tests run on the large and small builds but not on the builds without the
back door (``small_nobackdoor`` and ``large_nobackdoor``).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Event
     - Tests
     - Cover points
   * - Single-bit tag error, repeat from the corrected row
     - ``test_ecc_single_tag``, ``test_stuck_tag_bit``, ``unit array``
     - ``fl2_bank_cov.cover_tag_single``,
       ``fl2_bank_decide_cov.cover_tag_error_repeat``,
       ``fl2_bank_cov.cover_wake_tag_repeat``
   * - Double-bit tag error, failed set
     - ``test_tag_double_bit``, ``test_tag_double_dirty``
     - ``fl2_bank_cov.cover_tag_double``,
       ``fl2_bank_decide_cov.cover_tag_double_error``,
       ``fl2_bank_decide_cov.cover_failed_set_slverr``
   * - Single-bit data errors and the correction pass
     - ``test_ecc_single_data``, ``test_ecc_correct_log``
     - ``fl2_bank_cov.cover_data_single``, ``fl2_bank_cov.cover_correction_pass``
   * - Double-bit data error in a clean line
     - ``test_ecc_double_clean_data``, ``test_refetch_race``,
       ``bank:refetch_race``
     - ``fl2_bank_cov.cover_data_double_clean``
   * - Double-bit data error in an L2-dirty line
     - ``test_ecc_double_dirty``, ``bank:data_double_error``
     - ``fl2_bank_cov.cover_data_double_dirty``
   * - Partial write onto a failed word
     - ``test_partial_write_ecc``, ``test_refetch_busy_write``,
       ``test_refetch_partial_write``, ``bank:refetch_busy_write``,
       ``bank:refetch_partial_free``, ``bank:refetch_partial_busy``,
       ``bank:refetch_busy_mem_error``, ``bank:refetch_partial_snoop_data``
     - ``fl2_bank_decide_cov.cover_merge_double_error``
   * - Double-bit data error in a clean line being evicted, with the owner's
       writes merged into the eviction (memory keeps its bytes where nothing
       was written, nothing is listed lost)
     - ``test_clean_double_evict``, ``bank:refetch_victim_write``,
       ``bank:refetch_victim_full``, ``bank:refetch_victim_write_error``,
       ``unit victim``, ``unit axi``
     - ``fl2_bank_cov.cover_write_strobed``
   * - Dirty line lost on eviction, walk or clean
     - ``test_evict_double_dirty``, ``test_retire_double_dirty``,
       ``test_maint_double_dirty``, ``bank:evict_dirty_failed_write``
     - ``fl2_bank_cov.cover_lost_insert``, ``fl2_bank_cov.cover_walk_lost``,
       ``fl2_reconfig_cov.cover_retire_lost_line``,
       ``fl2_reconfig_cov.cover_maint_lost_line``
   * - Reads of a lost line, and LOST_CLEAR
     - ``test_lost_overflow``, ``test_retire_double_dirty``
     - ``fl2_bank_decide_cov.cover_lost_line_slverr``,
       ``fl2_bank_cov.cover_lost_clear``
   * - Lost-line list full
     - ``test_lost_overflow``, ``unit errors``
     - ``fl2_bank_cov.cover_lost_overflow``
   * - Memory errors in the log
     - ``test_mem_read_error``, ``test_mem_write_error``
     - ``fl2_bank_cov.cover_fill_error_report``,
       ``fl2_bank_cov.cover_write_error_report``
   * - Scrubber
     - ``test_scrub_idle``, ``test_scrub_vs_writeback``, ``unit errors``
     - ``fl2_bank_cov.cover_scrub_read``, ``fl2_bank_cov.cover_correction_pass``
   * - Scrub interval changed between two scrub reads, enable cleared while a
       scrub read waits
     - ``test_scrub_interval_change``, ``test_scrub_enable_toggle``
     - ``fl2_bank_cov.cover_scrub_read``

The scrub read timing is taken from the SRAM back door, which logs every read
of a bank's check-byte macro with its rising edge. A scrub read reads a data
row, so in rows that nothing else reads every logged read is a scrub read.
Both tests first fill the sets the scrubber will reach with clean lines that
no L1 holds. ``test_scrub_interval_change`` then runs with no traffic. It sets
``SCRUB_INTERVAL`` to 16, enables the scrubber, and changes the interval to
103 and later to 40, each time about five edges after a scrub read. The gap
from each scrub read of a bank to the next must be the interval that the
register held at the earlier read, so the test expects 16, 16, 16, 103, 103,
103, 40 and 40, and a write too close to a read to tell which side it fell on
fails the test.

``test_scrub_enable_toggle`` sets ``SCRUB_INTERVAL`` to 16 and first
measures, with no traffic, how many edges after a ``SCRUB_CTRL`` write its
effect reaches the data reads. It clears the enable 16, 15, 14 and down to 9
edges after a scrub read, and the latency is 16 minus the shortest distance
at which the next read still comes. Every longer distance must keep that
read and every shorter one must drop it. The test then runs traffic on the
last three sets of every bank, with more lines than ways and short memory
latency, so that fills, write-backs and partial-write merges keep the
internal passes busy. Sixteen times it sets ``SCRUB_CTRL`` for a few tens of
cycles and clears it so that the clear reaches the scrubber when its next
read is due, or a cycle later. A clear counts as coming while a read was due
if, by the time it takes effect, the enable had been set for 16 cycles since
the bank's last scrub read and no read had come, and at least one clear must
count. No scrub read may come while the enable is clear, the rows read must
follow each other (so the log missed none), and the traffic is checked
against the shadow memory as in every test.

Registers and interrupts
------------------------

``test_regs_access`` and ``unit regs`` check the access type and reset value
of every register and the four interrupt outputs, and ``unit regmap`` checks
the C header against the register map. The interrupt cover points show each
output rising in the top-level tests (``test_ecc_correct_log``,
``test_ecc_double_dirty``, ``test_tag_double_bit``, ``test_retire_recommission``):
``fl2_top_cov.cover_irq_corrected``, ``fl2_top_cov.cover_irq_uncorrectable``,
``fl2_top_cov.cover_irq_fatal`` and ``fl2_top_cov.cover_irq_maint``.

Commit, retirement and maintenance
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Feature
     - Tests
     - Cover points
   * - Commit of new masks
     - ``test_commit_alloc``, ``test_commit_isolation``, ``bank:commit_victim``
     - ``fl2_reconfig_cov.cover_commit_accepted``,
       ``fl2_reconfig_cov.cover_commit_finished``,
       ``fl2_bank_cov.cover_commit_applied``, ``fl2_bank_cov.cover_commit_done``
   * - Commit after a miss chose a victim the new masks forbid
     - ``test_commit_forbidden_victim``
     - ``fl2_bank_cov.cover_commit_old_fills``
   * - Rejected commands
     - ``test_retire_rejected``
     - ``fl2_reconfig_cov.cover_commit_rejected``,
       ``fl2_reconfig_cov.cover_retire_rejected``,
       ``fl2_reconfig_cov.cover_recommission_rejected``,
       ``fl2_reconfig_cov.cover_maint_rejected``
   * - Commands written before initialisation ends
     - ``test_first_cycle_commands``, ``test_first_cycle_access``
     - ``fl2_reconfig_cov.cover_commit_before_init``,
       ``fl2_reconfig_cov.cover_walk_before_init``
   * - Retirement under traffic and recommissioning
     - ``test_retire_recommission``, ``test_retire_traffic``,
       ``bank:retire_walk``
     - ``fl2_reconfig_cov.cover_retire_accepted``,
       ``fl2_reconfig_cov.cover_retire_finished``,
       ``fl2_reconfig_cov.cover_recommission_accepted``,
       ``fl2_bank_cov.cover_walk_retire``,
       ``fl2_bank_decide_cov.cover_walk_snoops``
   * - Walker meets a held line or runs out of room
     - ``test_walker_fill``, ``test_walker_late_fill``,
       ``test_walker_busy_line``, ``test_walker_cleanunique``,
       ``bank:retire_fill``
     - ``fl2_bank_decide_cov.cover_walk_revisit``,
       ``fl2_bank_cov.cover_walk_no_room``
   * - Commit while a retirement runs
     - ``test_retire_rejected``
     - ``fl2_reconfig_cov.cover_commit_during_retire``
   * - Reset of one or two cycles while a retirement walks
     - ``test_retire_reset_one_cycle``, ``test_retire_reset_two_cycles``
     - ``fl2_bank_cov.cover_walk_retire``
   * - Maintenance kinds
     - ``test_maint_ops``, ``bank:maint_clean``, ``bank:maint_range``
     - ``fl2_reconfig_cov.cover_maint_clean``,
       ``fl2_reconfig_cov.cover_maint_invalidate``,
       ``fl2_reconfig_cov.cover_maint_clean_invalidate``,
       ``fl2_bank_cov.cover_walk_clean``, ``fl2_bank_cov.cover_walk_invalidate``,
       ``fl2_bank_cov.cover_walk_clean_invalidate``
   * - Maintenance scopes
     - ``test_maint_ops``, ``bank:maint_range``
     - ``fl2_reconfig_cov.cover_maint_entry``,
       ``fl2_reconfig_cov.cover_maint_all``,
       ``fl2_reconfig_cov.cover_maint_range``,
       ``fl2_reconfig_cov.cover_maint_range_large``,
       ``fl2_reconfig_cov.cover_maint_finished``,
       ``fl2_bank_cov.cover_walk_entry``, ``fl2_bank_cov.cover_walk_all``,
       ``fl2_bank_cov.cover_walk_range``

Every feature at once
---------------------

The tests above mostly exercise one feature at a time, while a user runs them
all together. ``uc1_all_features`` runs use case 1 traffic from every core,
with some NoSnoop and cache maintenance requests, on the hot and conflict
lines. Meanwhile the scrubber reads at an interval of 16 to 24 cycles, the
testbench flips single bits in tag and data entries through the back door,
and a software thread on the APB host commits random masks, retires a way and
recommissions it, and runs set/way, range and whole-cache cleans and cleans
and invalidates, polling each status register as a driver would. A word or
tag entry that already fails is never flipped again, so every value must come
back right and no uncorrectable error may be reported.

The software also owns a few lines that the traffic never touches, one core
holding each, so that what a command does to them is exact. For example, the
way it retires is the way of such a line, so the holder must see a
CleanInvalid and memory must be current at ``done``. The first operation of
each maintenance kind is aimed at such a line after its holder has stored to
it, so the holder must be snooped and the line written to memory once. A
whole-cache operation must also leave every other software line current in
memory, and clean or gone. After the recommission, one core is allowed only
that way and its next fill must land there.

Another set of lines stays clean and unheld. Only the scrubber reads their
data rows, and only the scrubber and the walks of the whole cache read their
tag rows, so a flip in one of them that goes away was corrected and reported,
and ``ERR_CORRECTED`` must be at least the number of those. A line that a walk
removes is loaded again after the command, and its flips are no longer
counted. After the traffic
the testbench flips a data bit in each of them again, and the scrubber must
clear one within a sweep.

The traffic is repeated in batches of its request count until every command
has run under it. The test fails unless each event was seen: two commits, the
retirement with its CleanInvalid, the fill into the recommissioned way, each
of the six maintenance kinds on a software line with its snoop and memory
write, back-invalidations at the ports while no walk is invalidating, a
corrected error in the log at a place where a bit was flipped, and the scrub
correction after the traffic. At the end a clean of every set and way, or of
every address, must leave memory equal to the shadow memory before the usual
flush and compare. The test plants no double-bit error and no memory error
response and never resets the block, so those stay with the array error and
reset tests.

The test runs on seed 1 of both builds in ``make test-full``
(``dv/tests/list_*_full.txt``) and not in CI, because its walks of the whole
cache under traffic make a run last minutes rather than seconds. ``make soak``
takes its tests from those lists too, so it runs the test on seeds 1 to 20 of
both builds.

Reset and performance
---------------------

``test_reset_mid_traffic``, ``uc1_reset`` and ``bank:random_reset`` reset
the block under traffic and check it afterwards from random SRAM contents.
``test_first_cycle_access`` issues requests on every port and on APB in the
first cycle after reset.

``test_reset_counted_b`` resets the block for one cycle while writes are
counted on the record ahead of them. Core 1 holds one line SharedClean and one
UniqueDirty, and memory answers reads after 100 cycles. On AWID 0 core 1 sends
three full-line WriteNoSnoops that miss, then an Evict of the clean line and a
WriteClean of the dirty one. Both hit and are answered while the
WriteNoSnoops wait, so they are counted on the record of the third. Core 1
gives every WACK 16 to 24 cycles after its B. With ``+at=b`` the only low
edge of ``rst_n`` comes right after the B of the third WriteNoSnoop, and with
``+at=trail`` right after the B of the Evict, the first counted B. The test
reads the counts of the write records of port 1 (``trail_q``), its one
internal signal. At the low edge it requires the planned B handshakes before
it, all OKAY on BID 0 and the last one at the edge before, two writes counted
at the B of the third WriteNoSnoop, at least one still counted at the low
edge, and no WACK of core 1 at that edge. After the reset every core presents
a request at the second edge with ``rst_n`` high, random traffic runs on the
same lines, and every line is read back from a core that does not hold it.
Every B after the reset must answer an AW taken since, and core 1 then writes
on AWIDs 1 to 15 only, so a B of AWID 0 at core 1 would be one of the writes
the reset cut.

``test_reset_mid_traffic`` and ``uc1_reset`` hold ``rst_n`` low for two to
seven rising edges. ``uc1_reset_short`` runs the traffic of ``uc1_reset``,
with 1,200 requests per core, and eight resets of one or two low edges, four
of each length. Each reset is aimed at one kind of work in flight: a B
response, an R beat, a snoop between AC and CR, or a memory write between AW
and B. Each pairing of aim and length is used once, in random order. After a
random wait of 200 to 800 cycles the test looks at every falling edge for work
of the aimed kind that must still be there at the low edge, and asserts the
reset when it finds it, or after 2,000 cycles. The low edge comes two rising
edges later, so a B or an R beat only counts while its ready is low, because
the AXI rules then hold it valid. The test records what was on the ports and
in the models at the low edge itself and prints it for every reset, with a
count per length at the end. Every core presents a request in the first cycle
after each reset (a load, a store, a WriteNoSnoop or a ReadNoSnoop), and AR
and AW leave the L1 models without gaps so that the request is on the port in
that cycle. Each of these requests is issued in the step that releases reset,
so it heads the queue of its channel and no traffic request of the core can
take its turn. It uses a line of its own in a random set, because the shadow
memory holds a NoSnoop write back while another core acquires its line. The
test fails if it measures on ``rst_n`` a reset of another length than it asked
for, if a core shows no AR or AW in the first cycle, if a request of that
cycle is not done within 5,000 cycles, if fewer than eight resets were made,
if either length is missing, and if any of the four kinds was never in flight
at a low edge.

``test_retire_reset_one_cycle`` and ``test_retire_reset_two_cycles`` hold
``rst_n`` low for one and for two rising edges while a retirement walks under
traffic, in eight rounds each. Marker lines in the retiring way (dirty in an
L1, dirty in the L2, shared and clean) in sets that nothing else uses show
that, in every bank, the walk has removed some of them and not others, and
``RETIRE_STATUS.busy`` is read just before. The back door also logs the
walker's visits as reads of tag rows that nothing else reads (the macro
models log their reads for this), and the low edge comes 3 to 10 edges after
a visit in bank 0 that came on time after the one before, a different
distance in each round, so the rounds meet every phase of the visits at the
default ``WALK_RATE`` of 8. Every core presents a request in the first cycle after
each reset. The test then checks that ``RETIRED``, ``RETIRE_STATUS``,
``STATUS`` and ``MASK_ACTIVE`` are back at their reset values, reads every
marker back (the shadow memory takes memory's contents at the reset), runs
the traffic again, and after the last round retires the way to its end. The performance limits of the specification are
measured by ``test_hit_latency``, ``test_hit_bandwidth``,
``test_commit_stall``, ``test_retire_traffic`` and ``test_stream_miss``,
whose figures are in the README. These have no cover points of their own.
``test_stream_miss`` with ``+ids=one`` puts every read of every core on
ARID 0, so each miss waits for the first beat of the one before it. It is not
in the CI lists and measures the cost of that rule (README, known issues).
The progress limit of the formal build is checked in simulation by the walk
of the proof harness (``make formal-walk``), whose ``progress`` assertion
fails any request of either L1 that goes 128 cycles without its last beat,
under the same environment bounds as the proofs. The top-level tests only
ask, through ``sva_progress`` in ``fl2_coherence_sva``, for a completion at
least every 4,000 cycles while a core has requests outstanding, because
some of them hold memory reads for 1,500 cycles on purpose.

Coverage
--------

The top-level testbench of the large and small builds and the bank and
ingress unit testbenches are compiled once, with Verilator's line, branch and
user coverage, and every run of ``make test`` on them writes its coverage data.
``make coverage`` merges the data of those runs with ``verilator_coverage`` and
runs ``dv/coverage/report.py``, so the figures cover exactly those CI runs: the
CI lists of the top-level tests on both builds, the bank unit tests with their
CI seeds and the ingress unit test on its three builds. The ingress unit test
is in because its bank model makes cases that the banks never produce, such as
a write held back until the bank takes an earlier CR. Run alone,
``make coverage`` builds and runs them first. The report
prints line and branch coverage per RTL unit (the folders under ``rtl/``) and in
total, and the cover points hit and missed. It fails when the total line or
branch coverage is under 90%, when a cover point named in this plan is missed
or missing from the design, when a cover point of the design is not named here,
when a run left no data, or when a file or line it needs is missing or cannot be
parsed. Test verdicts are not judged here, because ``make test`` does that, so a
test that fails for a known issue still adds its coverage.

A line counts as covered when every Verilator line point on it was reached,
in any instance of either build. Verilator puts line points on procedural
statements only, so continuous assignments are not counted. Branches are the
``if`` and ``else`` arms, the arms of ``?:`` inside procedural code, and the
``case`` items. The build without the SRAM back door (``small_nobackdoor``),
the runs that only ``make test-full`` makes and the unit testbenches other
than the bank and ingress ones are not part of the figures. The first runs
tests that also run on the small build with the back door.

Exclusions are kept in ``dv/coverage/exclusions.tsv``, each with its reason,
and a row that no longer matches a line fails the report.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Excluded
     - Reason
   * - ``rtl/*/*_sva.sv``, ``rtl/*/*_cov.sv``
     - bound checkers and cover point modules, verification code kept beside
       the units
   * - SRAM wrapper code under ``FL2_SRAM_BACKDOOR``
     - testbench back door, never synthesized
   * - constant functions of ``fl2_secded_enc`` and ``fl2_secded_dec``
     - evaluated at elaboration, never run in simulation
   * - ``NUM_BANKS == 1`` arms of the AXI master's ID helpers
     - taken only by the formal build
   * - default arms of the reconfiguration steps, the snoop queue state, the
       MSHR staging state and the scrubber's refetch state
     - every encoding is named or never written, so they cannot be reached

Gaps
----

The last ``make coverage`` (its scope is stated with the figures in the README)
left these lines and branches unreached. None of them is excluded, because each
can happen in the block.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Scenario not reached
   * - ``fl2_bank_decide``
     - an owner's WriteBack or WriteClean whose strobes cover part of a
       word, meeting a busy line (the L1 models write whole lines back)
   * - ``fl2_bank_decide``
     - a WriteBack or WriteClean from a core that is not the owner, meeting
       a busy line or a line being evicted, and an Evict that no longer
       hits, meeting a line being evicted
   * - ``fl2_bank_decide``
     - a read of a lost line by the request that held the line's reservation
   * - ``fl2_bank_decide``, ``fl2_mshr_entries``
     - a walker visit that keeps its line and issues no other MSHR command,
       so that it releases the reservation it holds, and the release of the
       last reservation of a reserved MSHR that has way waiters
   * - ``fl2_mshr_entries``, ``fl2_mshr_stage``
     - a tag error found by a completion or merge pass, which cancels the pass,
       and a merge pass that waits more than one cycle for its staged write
   * - ``fl2_scrubber``
     - a refetch whose line is released, or whose revisit finds a tag error,
       while its memory read is in flight
   * - ``fl2_bank_decide``
     - a read behind an older read of its ARID sent back while its own port
       holds the reservation of its line, which the port never sends, in
       the path of a tag error
   * - ``fl2_ingress_dispatch``
     - a read and a write of one line taken by a port in the same cycle
   * - ``fl2_ingress_read``
     - a bank's answer to a read that reaches its slot in the cycle in
       which the snoop port announces the read's line, which the bank's
       same-set ordering keeps from happening (the port checker asserts that
       no answer reaches a slot whose line has an issued snoop)
   * - ``fl2_err_log``
     - an error counter reaching its maximum
   * - ``fl2_regs_err``
     - SCRUB_INTERVAL written below its minimum, and LOST_ENTRY read with
       LOST_SELECT naming a bank at or above ``NUM_BANKS``, which only the
       small build can write
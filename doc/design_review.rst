Faridabad-L2 design review
==========================

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan and who reported only faults they
could show with a concrete case. Rows A1 to A15 come from that review. A
second review of the amended plan, worked on paper with nothing run, gave
rows B1 to B6. Rows C1 and C2 come from a later read of the landed block
against ACE and the interface specification, and C3 from a bank unit random
test run while C1 was fixed. Rows D1 and D2 come from working cases through
the design of the way walker and the reconfiguration engine on paper before
their RTL, and D3 and D4 from a later pass over the landed walker (D3 by
reasoning, D4 while the AXI priority was built). Both change the plan. Every
fix below is part of the current architecture, and two of them (B2 and B5) replace parts of earlier fixes (A3
and A15). Some of the fixes belong to features that are not built yet, and
the last column says which. Rows E1 to E5 were found while the error
handling, the scrubber and the lost-line list were designed. They were worked
on paper against the RTL, and E1 changes the plan. Rows F1 and F2 were found
when the pipelining of the P1 decision, the error handling and the way walker
were put together. Rows G1 to G4 were found while the refetch of failed
clean lines was designed, worked on paper against the RTL, and G2 narrows the
plan's rule that a WriteBack is never NACKed by a busy line. Row G5 was found
by the top-level refetch race test on the landed refetch and reproduced by a
bank unit test before it was fixed.
Rows G6 and G7 are writes into a busy clean line, one found by a top-level
test and one by reading the RTL, and were worked on paper through the cases
around them before the RTL was changed. Row G8 came up in that work and was
fixed later. Its fix changes what the AXI4 master port shows, because a
write-back may now leave some write strobes low. Row H1 was found by a cycle
trace of a top-level test on the landed block and reproduced by a directed
test before it was fixed.

Rows J1 to J3 are two hangs at the ACE ports, found on the landed block with
the inputs given in each row and reproduced by top-level tests before they
were fixed. The fixes of J1 and J3 change the plan, so each went through a
review on paper by a reviewer who had no part in it and read only the
requirements and the documents. Rows J4 to J7 come from the review of the
write records, and J8 was found by reasoning while J5 was fixed. Rows K1 to
K7 come from the review of the way queue, and row K8 from a failure of a
top-level test traced on the landed queue. Rows L1 to L9 come from the
review of the fixes of rows J4, K3 and K8, that is the counted write-backs,
the reads sent back while behind and the held ready responses. Rows V8 to
V11 are checkers that failed on legal input and a known-issue list that
excused any failure of a listed test.

Rows V1 to V6 come from a read of the verification of the landed block. They
are weaknesses of the testbench, not faults of the design, and each names the
check that closes it. Where such a check found a design fault, the row says so
and the fault is listed in ``dv/known_issues.txt``. Row V7 comes from failures
of ``make soak`` that were traced to the L1 model of the testbench.

The last column names the test or run that covers each row. Top-level tests
are in the lists under ``dv/tests`` (``case_`` tests replay the files in
``dv/tests/cases``), and bank unit tests are in ``dv/unit/bank``. The
top-level tests and the bank unit tests named here were last run by
``make test`` on both builds with the seeds of their lists and passed, except
where the row says otherwise or the test is in ``dv/known_issues.txt``. Of ``make model``, the
directory model was run and found no error, and the bank-pipeline model was
not run for this table. Pending means the test is not written yet, and not
built means the RTL does not have the feature yet. For the second review the column closes each case as fixed,
already handled, not built yet or still open.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 32 18

   * - Row
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - A1
     - Core 0 holds X UniqueDirty and sends WriteBack X. Core 1's
       ReadUnique X snoops core 0 first, which answers IsShared high without
       data because its data travels with the write. The bank used its
       stale copy, NACKed the WriteBack on the busy line and later dropped
       it, losing the data. A back-invalidation crossing a WriteBack did the
       same.
     - Data corruption
     - WriteBack, WriteClean and Evict are never NACKed. They merge into the
       MSHR holding the line, and an MSHR whose owner answers IsShared high
       without data waits for that write (narrowed by B4).
     - ``test_snoop_vs_writeback``, ``case_snoop_vs_writeback``,
       ``case_backinval_vs_writeback``, bank unit ``snoop_write_back`` and
       ``evict_crossing_write``, ``make model`` (directory model)
   * - A2
     - Core 0 sends ReadShared B, then ReadShared A with the same ARID, to
       one set, with one allowed way. A hits and waits behind B, B must
       evict A, the back-invalidation of A waits for RACK A, and that waits
       for B. Sending the snoop anyway lets core 0 install A after the L2
       dropped it.
     - Deadlock or inclusion loss
     - A response is committed at its first beat. A snoop to a line whose
       response to that core is still behind an older read of its ARID
       discards the response, and the ingress replays the read. A ready
       response that is not behind holds the snoop until its RACK (row K3).
       RACK and WACK holds are per line, apart from the short hold of every
       snoop after the B of a counted write (row J4).
     - ``test_same_id_one_way``, ``make model`` (bank-pipeline model, not
       run for this table)
   * - A3
     - X is L2-dirty and core 0 holds a newer dirty copy. The eviction put
       both copies in two write-back entries with different AXI IDs, so
       memory could keep the older one. A MakeUnique miss allocated without
       a memory read and skipped the pending write-back check, with the same
       race.
     - Lost write
     - At most one write per line in flight. The eviction writes one entry
       after all back-invalidation responses, with the L1 data replacing
       the L2 copy. MakeUnique now fills from memory (B2), so the AR check
       against pending write-backs covers it.
     - ``test_dirty_victim_both``, ``test_makeunique_after_evict``
   * - A4
     - Two ReadShared misses to X merged on one MSHR and both were granted
       UniqueClean, so two cores could write.
     - Single-writer violation
     - ReadShared is always answered IsShared high and never makes the
       reader owner. Only ReadShared and ReadNoSnoop merge, onto a
       ReadShared or ReadNoSnoop fill.
     - ``test_merged_readshared``, bank unit ``merge_read_shared``
   * - A5
     - While an MSHR snooped for a hit on A in set s, way 2, a miss in set s
       picked way 2 as its victim. A was in flight twice and core 1 ended up
       holding A dirty with no L2 entry.
     - Inclusion loss
     - Every MSHR and woken waiter records the (set, way) it holds or has
       reserved, and victim choice leaves those ways out.
     - ``test_victim_reserved_way``, ``case_victim_waiter_reservation``,
       bank unit ``victim_reserved``
   * - A6
     - Core 0's CleanUnique X was NACKed behind the eviction of X, lost its
       copy to the back-invalidation, then missed and completed without
       allocating. Core 0 could finish a full-line store and hold X dirty
       with no L2 entry.
     - Coherence violation
     - A CleanUnique miss allocates and fills like ReadUnique.
     - ``test_backinval_vs_cleanunique``, bank unit ``clean_unique_lost``
   * - A7
     - A miss waiting for a way waited for the next fill in its set, but
       both reservations there ended with a memory error, so no fill came.
       Retiring a core's only allowed way made every miss of that core wait
       forever.
     - Deadlock
     - A request waiting for a way is woken by any release of a reservation
       in its set. A retirement that would leave a core without a way is
       rejected.
     - Fill errors: bank unit ``fill_error``, top-level
       ``test_fill_error_ways``. Retirement: register unit test
       (``make -C dv/unit/regs test``), top-level ``test_retire_rejected``.
   * - A8
     - The scrubber read X with a single-bit error, and its correction write
       overwrote a full-line WriteBack that landed in between. A 4-byte
       WriteNoSnoop merged into a word with a double-bit error re-encoded
       it, so later reads returned corrupt bytes with OKAY.
     - Data corruption
     - Correction writes are second passes under an MSHR. A merge never
       re-encodes a failed word. It fails with SLVERR on an L2-dirty line
       and refetches a clean one before merging.
     - Fixed, ``test_scrub_vs_writeback`` (scrubber),
       ``test_partial_write_ecc`` (SLVERR on a dirty line, refetch of a clean
       one) and ``test_ecc_double_clean_data`` (the same refetch on a read)
   * - A9
     - A retirement or set/way clean written in the first cycle after reset
       walked tag rows not yet initialised, wrote random data to random
       addresses and raised false fatal errors.
     - Data corruption
     - Commits, retirements, maintenance and the scrubber wait until every
       bank has initialised its tags, and show busy meanwhile.
     - Commits: ``test_first_cycle_access``. Retirement and maintenance
       written in the first cycle: register unit test, and
       ``test_first_cycle_commands`` over tag rows filled with valid dirty
       entries. Scrubber: not built.
   * - A10
     - Retiring a fully dirty way of the large build writes 1,024 beats on
       the one W channel, which a 512-cycle estimate ignored, and four
       write-back entries per bank held for a 60-cycle B could not keep up.
     - Requirement at risk
     - Eight write-back entries per bank, at most half for internal work.
       The walker is paced by free entries and yields AXI to requests. The
       measurement states its workload and W load.
     - Walker pacing and the pool limits are built and checked by
       ``fl2_way_walker_sva``. Yielding AXI to requests is not built.
       ``test_retire_traffic`` (``make perf-retire``).
   * - A11
     - Re-pointing every MSHR whose reserved way became forbidden ran at
       internal priority and could need a second eviction, stalling requests
       well past 16 cycles.
     - Requirement missed
     - No re-pointing. Reservations made before the commit land where they
       were reserved, a bank reports done once none is left, and from then
       on no allocation lands outside the new masks.
     - Bank unit ``commit_victim`` (stall at most 2 cycles), top-level
       ``test_commit_forbidden_victim`` and ``test_commit_stall_same_traffic``
       (``make perf-commit``, 1 cycle on both builds). The older
       ``test_commit_stall`` is a known issue, because its saturated memory
       turns a one-cycle shift into a different response order.
   * - A12
     - Granting UniqueClean on ReadShared made the last reader owner, so
       about three quarters of random shared reads needed a snoop, more
       than the hit bandwidth budget allows.
     - Requirement missed
     - ReadShared is answered IsShared high.
     - ``test_hit_bandwidth`` (``make perf-bandwidth``, 4.0 beats per
       cycle)
   * - A13
     - The MSHR line buffer delivers 128 bits a cycle, but a completion
       pass writes a whole line at once.
     - Performance
     - A 512-bit staging register per bank gathers the line before the
       completion pass.
     - ``test_stream_miss`` (``make perf-stream``)
   * - A14
     - The path from the tag RAM output through the syndrome, hit and owner
       checks to the data RAM write enable took about 11.3 ns of 12.5 at the
       slow corner.
     - Timing
     - Data RAM writes move to P2 and use registered results, with a bubble
       behind every writing operation.
     - ``make synth`` timing report, not run for this table
   * - A15
     - A double-bit error in a tag entry loses the line's address and
       holders, so a dirty line or an L1 copy cannot be found.
     - Uncontained error
     - No correction is possible without the address. It will be reported
       as fatal with set and way, asking software for a reset, and B5 adds
       containment until then.
     - Fixed, ``test_tag_double_dirty`` (failed set) and
       ``test_tag_double_bit`` (log and fatal interrupt)
   * - B1
     - A WriteClean merged into an MSHR removed the writer from the
       holders, but the writer still held the line SharedClean. A later
       ReadUnique by another core did not invalidate it, so it went on
       reading stale data while the other core wrote.
     - Coherence violation
     - Only a merged WriteBack or Evict removes the writer. After a merged
       WriteClean the writer keeps its holder bit, and its ownership, unless
       the MSHR's own snoop invalidated it.
     - Fixed in the design as planned, ``test_writeclean_merge``,
       ``case_writeclean_merge``
   * - B2
     - MakeUnique sent MakeInvalid, which destroyed the only dirty copy, and
       its unsent response was then discarded by a snoop. The replayed
       request found no dirty data, and stale memory data became visible.
     - Data corruption
     - MakeUnique is handled exactly like CleanUnique. Other holders get
       CleanInvalid, their dirty data is kept, and a miss fills from memory.
     - Fixed, ``test_makeunique_discard``
   * - B3
     - A stuck tag bit gave a single-bit error on every read of its row, and
       each replay reread the RAM, so every access to that set replayed
       forever, the retirement walk included.
     - Hang
     - The replay runs from the corrected row held in a register with the
       set still blocked. Tag entries of retired ways are ignored in lookup
       and in error checks.
     - Fixed, ``test_stuck_tag_bit``. Retired ways are ignored since
       retirement was built, with no test of a stuck bit in a retired way.
   * - B4
     - An owner in UniqueClean answers a snoop IsShared high without data
       when it keeps a shared copy. The MSHR waited for a merging write that
       never came. The same happened when the owner's write had already been
       applied before the snoop.
     - Deadlock
     - The MSHR waits only if the ingress reports a WriteBack or WriteClean
       to that line from that core on AW, or buffered and not yet applied at
       the bank. Otherwise the L2 copy is current.
     - Fixed, ``test_clean_owner_snoop``, ``case_clean_owner_isshared``
   * - B5
     - A double-bit error in the tag entry of a dirty line made the line
       unreachable. A later read of it missed, fetched stale memory data and
       returned it with OKAY.
     - Silent data corruption
     - The set is marked failed. Every request that misses in that set is
       answered SLVERR until reset, WriteBack, WriteClean, Evict and clean
       misses included.
     - Fixed, the failed-set rule is built in the bank,
       ``test_tag_double_dirty``
   * - B6
     - WriteNoSnoops filled every write buffer entry of a port while they
       waited on an eviction, and the eviction waited for that port's
       WriteBack, which could not enter the buffer.
     - Deadlock
     - Part of each port's write space is reserved for WriteBack, WriteClean
       and Evict, chosen at acceptance. These may be dispatched past blocked
       WriteNoSnoops. The reserved part is now records and a buffer (row
       J1).
     - Fixed, ``test_nosnoop_fill_writeback``
   * - D1
     - A set/way clean handled like an eviction without a fill. The owner's
       WriteBack crossing the CleanShared snoop merged into the write-back
       entry only, the clean then cleared L2-dirty, and the L2 kept the old
       data marked clean while memory had the new data.
     - Data corruption
     - A walker visit is handled like a CleanShared, MakeInvalid or
       CleanInvalid hit with no requester, under an MSHR marked as work,
       so merges follow the rules of a clean.
     - Fixed, bank unit ``maint_clean`` and ``retire_walk`` (random
       traffic with crossing write-backs)
   * - D2
     - A retirement accepted during a commit was checked against the active
       masks only. The commit's new masks gave a core only the retiring way,
       so once the commit finished that core had no way left.
     - Deadlock
     - While a commit is busy a retirement must leave every core a way
       under both the old and the new masks.
     - Fixed, register unit test
   * - D3
     - Three cores take turns asking for X with ReadUnique while the way of
       X is retired. Each request snoops the last owner under an MSHR, and
       when that MSHR ends it hands X to the next waiter. The walker's visit
       to the set finds the way held at every repeat, so the retirement
       does not end while the cores keep going.
     - Unbounded retirement
     - The oldest repeated visit of a bank claims its entry. The MSHR
       holding it keeps the line for the walker when it ends, new requests
       wait behind the visit as line waiters, and the visit takes the MSHR
       over with its waiters or releases it.
     - Fixed, bank unit ``walk_busy_line``, and ``fl2_mshr_sva`` bounds
       the time a line is kept for the walker
   * - D4
     - The plan serves request-driven AXI traffic ahead of the way walker.
       Taken strictly, banks that keep streaming victim write-backs hold a
       retirement's write-backs off AW for as long as they stream, and the
       retirement cannot end.
     - Unbounded retirement
     - Request write-backs go first, but a waiting walker write-back takes
       the next AW after four request AWs, in its bank and again in the
       AXI master.
     - Fixed, AXI unit test (exact order against a reference count), victim
       unit test, and ``test_retire_write_priority``, which checks every
       grant of the bank and master arbiters against the rule while a dirty
       way retires under clean traffic. The retirement limit still holds in
       ``make perf-retire``, whose traffic writes nothing, so it does not
       exercise the priority.
   * - V1
     - The case files replay the counterexamples of the protocol models, but
       the case format could not set allocation masks, so the cases that
       need an eviction never reached it. No replay checked that its race
       happened, so every one passed whatever the block did.
     - Missed test
     - A case can commit allocation masks through the APB host, set the
       snoop answers and delays of an L1, wait for a snoop, and must name
       the snoop its race depends on in an ``expect`` line, which is checked
       against the snoops the L1 answered. A replay that misses its race or
       times out waiting for a snoop fails.
     - The ten ``case_`` tests on both builds. Without their mask lines the
       four cases that need an eviction fail.
   * - V2
     - Inclusion was checked when an L1 state changed and in a sweep every
       32 cycles, so a holder bit dropped or a held line invalidated by the
       block alone was seen up to 32 cycles late, or not at all if it was
       restored in between.
     - Missed check
     - The SRAM models log every tag row write. In the cycle of the write
       the testbench compares the row with the one it replaced and checks
       inclusion and ownership for the lines of every changed entry, besides
       every line whose L1 state changed. The sweep is off by default
       (``+sweep_interval``). The specification keeps a victim's tag entry
       valid until its eviction has ended, and no test found a write that
       moved a line's record.
     - ``tb_selftest`` (a holder bit cleared by the back door must be
       reported within two cycles), and every top-level test
   * - V3
     - Random tests ran on one or two seeds each, with a few hundred
       requests per core, so a line was rarely evicted and refilled more
       than a few times.
     - Missed test
     - ``make soak`` runs every random and use case 1 test on seeds 1 to 20
       on both builds, outside CI, and ``uc1_stress``, ``uc1_conflict`` and
       ``uc1_all_types`` with 5,000 requests per core (``+requests``) on
       seeds 1 to 5.
     - ``make soak``, result in the README
   * - V4
     - The RAM wrappers were simulated only with the back door define
       ``FL2_SRAM_BACKDOOR``, never as they are synthesized.
     - Missed test
     - ``make test`` builds the small build a second time without the define
       and runs two tests on it, and ``make test-full`` does the same with the
       large build. The testbench describes the tag and data
       macros from the row formats of the specification, so its checks
       still read the arrays. These tests flip no bits, and these builds
       compile the random tests and ``test_dirty_victim_both`` only.
     - ``uc1_hot`` and ``test_dirty_victim_both`` on ``small_nobackdoor``
       and ``large_nobackdoor``
   * - V5
     - The L1 model always gave up a unique copy after passing dirty data
       to a CleanShared snoop, so a block that stops treating such a core as
       owner could not fail any test.
     - Missed test
     - The L1 model keeps UniqueClean after passing dirty data to a
       CleanShared snoop, and keeps a clean unique copy unique, each at
       random. A directed test works through the case: core 0 holds X
       UniqueDirty, core 1 sends CleanShared X, core 0 passes its data and
       keeps X UniqueClean, stores silently, and core 1's ReadShared X must
       snoop core 0 and return the new data. It also checks that the
       CleanShared answer with PassDirty happened.
     - ``test_clean_shared_unique`` on both builds, ``rand_clean_shared``,
       ``uc1_all_types``
   * - V6
     - No test filled every allowed way of a set with reservations, so a
       miss answered SLVERR for lack of a way, or never woken, went unseen.
     - Missed test
     - A directed test gives two cores the same one or two ways, fills them
       with outstanding fills (slow memory, and a fill that fails with a
       read error), checks at the further miss that those memory reads are
       still in flight, and requires the miss to complete without SLVERR,
       before the slow fill when the failed fill released a way.
     - ``test_reserved_set_wait`` on both builds
   * - V7
     - ``make soak`` had nine runs fail ``sva_slot_holder`` or
       ``sva_slot_unique`` of the bound checker, with no data error. In
       every one the L1 model took the last beat of its read of the watched
       line, dropped the line at once and sent an Evict (in one run a
       MakeInvalid) of it before the RACK of the read. The bank applied
       that request as specified while the read slot still waited for the
       RACK, so the entry no longer listed the core. For example, in
       ``uc1_backpressure`` seed 3 on the small build, core 0 takes the
       last beat of a ReadShared in cycle 683, sends Evict on AW in cycle
       684 and gives the RACK in cycle 690, and in between the entry drops
       core 0 and keeps core 1. ACE ends a read only at its RACK, and the
       interface specification allows one transaction per line at a core,
       so the L1 model broke an L1 obligation. The checker was right, and
       an exemption of such slots from the slot rules was not taken.
     - Illegal stimulus
     - The L1 model holds the next transaction of a line until it has
       given the RACK or WACK of the previous one, and counts the requests
       it held. The new assertion ``sva_rack_first`` fails any request of
       the watched line between the last beat of a read of it and that
       read's RACK, so an L1 that breaks the obligation is reported at the
       request.
     - The nine soak runs, rerun with the plusargs of ``make soak``
       (``uc1_backpressure`` seeds 3 and 10, ``uc1_stress`` seeds 6, 7
       and 17, and ``uc1_stress`` with 5,000 requests seed 5 on the small
       build, ``uc1_stress`` seed 15 and with 5,000 requests seeds 3 and 5
       on the large build). All nine pass and each counts the requests
       its L1 model held. ``make test`` on the small build then passed
       except ``test_ecc_random_flips`` seed 68, whose random traffic no
       longer gave it an unheld dirty line to fail. When the traffic
       leaves none, the test now has a core write a line and give it back
       with WriteBack before it plants the double-bit error. Seeds 60 to
       70 pass on the small build and seeds 68 and 69 on the large build,
       and the soak of the present RTL passed every run (README, Soak
       result).
   * - C1
     - Core 0 holds X UniqueDirty and core 1 sends CleanShared X. Core 0
       answers DataTransfer, PassDirty and IsShared and keeps X
       UniqueClean, as ACE allows. The block recorded core 0 as a plain
       sharer, core 0 stored to X silently, and core 1's ReadShared X was
       then served from the L2 without a snoop and returned stale data.
     - Data corruption
     - After a CleanShared snoop an owner that keeps a copy stays owner, and
       the L2 copy is clean once memory has the data. The specification no
       longer asks the L1 to keep at most SharedClean. The directory model
       lets the L1 keep UniqueClean and orders a CR ahead of any write its
       core issues after it, as the RTL does.
     - Bank unit ``clean_shared_owner`` and the L1 choice in the bank unit
       random tests, ``make model`` (directory model). The top-level
       ``test_clean_shared_unique`` (row V5).
   * - C2
     - Core 0 may use ways 4 and 5 of set s. A snooping hit holds way 4 and
       a fill that will fail holds way 5, and core 0 misses again in s. The
       miss waited only on the first of the two MSHRs, so the failed fill
       did not wake it. A miss that found no MSHR in the set at all was
       answered SLVERR, which the specification allows only for a failed
       set.
     - Hang or false error
     - Such a miss is always NACKed onto an MSHR that holds a way in the
       set, and every retirement or freed reservation in the set wakes the
       way waiters of every MSHR in that set, except a port that also waits
       on that MSHR for its line, which is woken when the MSHR ends. SLVERR
       for lack of a way is left only to a failed set.
     - Bank unit ``way_wait``, top-level ``test_reserved_set_wait`` (row
       V6).
   * - C3
     - Core 3's partial WriteBack of X merged into the MSHR of X and waited
       for its second pass. Meanwhile a write of core 3 to another line
       merged, and core 3 answered the MSHR's snoop of X with IsShared and
       no data while the ingress still listed the WriteBack of X. The snoop
       engine kept one merged-write record per core, which now named the
       other line, so it waited for a write of X that had already merged,
       and X hung.
     - Hang
     - The snoop engine keeps the last merged write and the partial write in
       its second pass by MSHR and core.
     - Bank unit ``random`` seed 9 (large build), which hung before the fix
   * - E1
     - The scrubber reads X at cycle t and finds a single-bit error. A
       full-line WriteBack of X writes the data RAM at t+3, and the
       correction write of the copy read at t then puts the old data back.
     - Silent data corruption
     - The plan made the correction under an MSHR. Instead, every data RAM
       write is compared with the row of each corrected copy in flight or
       waiting, and a match discards the copy, so the correction pass can
       only write over unchanged data. It needs no MSHR and no staging
       register.
     - Fixed, ``test_scrub_vs_writeback``, and ``fl2_bank_correct_sva``
       in every bank and top-level test
   * - E2
     - X is L2-dirty and its data row has a double-bit error. A miss evicts
       X, the failed copy reaches the write-back entry, and a read of X that
       misses behind the eviction waits for the entry. When the entry is
       dropped instead of written, the fill reads stale memory data and
       returns it with OKAY, before the lost-line list has X.
     - Silent data corruption
     - A dirty write-back entry with a failed copy answers the line lookup as
       if its line were listed, from the cycle the copy lands until the
       entry is dropped, and the list takes the line in that same cycle.
     - Fixed, ``test_evict_double_dirty``
   * - E3
     - Software clears every lost-line entry in the cycle in which the bank
       lists X again. The insert saw X already listed and did nothing, and
       the clear then removed it.
     - Silent data corruption
     - An entry cleared in the same cycle counts as free and not as listed.
     - Fixed, ``fl2_lost_list_sva``
   * - E4
     - A read of X misses while the write-back of X waits for its B, and the
       B comes back with an error. The fill was held only until the B, so
       it reads stale memory data and returns it with OKAY. The line goes on
       the lost-line list one cycle too late for that read.
     - Silent data corruption
     - The completion pass of a miss checks the lost-line list again, and a
       read whose line was listed while its fill was outstanding fails like
       a fill with a memory error. The fill is held until the B, so the
       line is always listed by then.
     - Fixed, ``test_mem_write_error``
   * - E5
     - A tag single-bit error, a data double-bit error and a memory read
       error reach one bank's error path in the same cycle, and the link to
       the error log takes one report per cycle.
     - Lost error count
     - Each source keeps its oldest report and a count of the rest, and the
       bank sends one report per cycle until every count is zero.
     - Fixed, ``fl2_err_queue_sva``, register unit test
   * - F1
     - Every P1 operation now reads the data RAM, because the exact decision
       comes too late for the RAM enable. A correction pass sits in P1 while
       the bank writes the corrected copy of its line, so the read and the
       write met in one cycle.
     - Lost correction or corrupt read
     - A correction pass never reads. The gate is taken from the P1
       operation register alone, so it stays off the tag paths.
     - ``fl2_bank_correct_sva``, ``test_ecc_single_data``,
       ``test_scrub_idle``
   * - F2
     - The two halves of the register block (the reconfiguration engine and
       the error registers) both took the register side of the
       configuration bus. Each field then had a driver in one half and an
       undriven output in the other, and synthesis unit by unit kept the x
       constant for the retirement, walk, mask and scrubber fields.
     - Netlist differs from the RTL
     - Each half takes its own modport, which names only its own fields.
     - ``make synth`` log without conflicting drivers
   * - G1
     - Cores 1 and 2 wait for clean line X, whose word 3 has a double-bit
       error, and the finished transaction reserves X for core 1. Core 1's
       read finds the failure, is NACKed and hands the reservation to core 2,
       whose read does the same. The refetch needs X free and never gets it.
     - Livelock
     - A refetch takes over a reserved line and keeps the reservation for its
       waiter, so the waiters queue behind it.
     - Fixed, found by reasoning, no directed test
   * - G2
     - Core 0 owns X, clean in the L2 with a failed word, and writes back a
       few bytes of that word while a refetch of X is open. The merge read
       finds the failed word and answers SLVERR, so the owner's data is lost.
       Letting the write wait in line instead can deadlock, because the next
       transaction on X may snoop core 0 and wait for exactly this write.
     - Data loss or deadlock
     - A WriteBack or WriteClean with strobes inside a word is NACKed while a
       refetch of its line is open and woken on MSHR 0, with no line wait, and
       merges after the refetch.
     - Fixed, bank unit ``refetch_partial_write``
   * - G3
     - Memory answers every read of X with SLVERR. A read that waited for the
       refetch of X finds the failed word again and starts another refetch,
       forever.
     - Livelock
     - A failed refetch marks the reads it wakes with a reservation as failed,
       and they are answered SLVERR.
     - Fixed, bank unit ``refetch_mem_error``
   * - G4
     - The deliver stage NACKs a read of a failed clean line and wakes it in
       the same cycle in which a retirement in P2 wakes another port. The
       response path carries one wake-up per cycle, so one is lost and its
       request sleeps forever.
     - Hang
     - Every repeat (tag error, failed clean line, partial write waiting for a
       refetch) is queued in the MSHRs and woken on MSHR 0 in a cycle with no
       other wake-up.
     - Fixed, ``fl2_bank_sva`` bound on the repeat wake-up, bank unit
       ``refetch_read``
   * - G5
     - Core 1's ReadShared finds word 0 of clean line X failed and queues the
       refetch, and core 0's ReadUnique of X takes the line first and
       invalidates core 1. The refetch finds X busy and is offered again in
       the first cycle its set leaves P2, every three cycles. The MSHR pass
       pick, made a cycle ahead, always sees the set blocked, and work goes
       ahead of the ports, so the ReadUnique never completes and neither
       read is answered.
     - Hang
     - A refetch turned back by a held line or a full internal pool waits
       until an MSHR retires or releases a line. Only a tag error offers it
       again at once.
     - Fixed, bank unit ``refetch_race``, ``test_refetch_race``
   * - G6
     - Core 0 owns X, clean in the L2 with word 6 failed, and writes back
       words 1 and 2 while core 1's ReadShared holds X and its snoop of
       core 0 waits for that write. The write was merged into the busy line
       without a read, so X turned L2-dirty around the failed word, the
       ReadShared got SLVERR and later reads kept failing, although memory
       still held word 6.
     - Repairable line lost
     - A WriteBack or WriteClean that leaves any byte low reads a busy clean
       line first, as it does a free one. A failure that read finds has the
       holding MSHR read the line from memory once its snoop answers are in,
       and the write's bytes go over that copy in the staging register before
       the holder goes on. The write never waits in line.
     - Fixed, bank unit ``refetch_busy_write``, ``test_refetch_busy_write``
   * - G7
     - As G6, but the write covers bytes 3 and 4 of one word. Its merge read
       found the failure and answered the write SLVERR, which dropped the
       owner's dirty data on an error that memory could repair. Repeating
       the write instead, as for an open refetch (G2), would never end,
       because the holder waits for that write and the scrubber's refetch
       waits for the holder.
     - Data loss
     - As G6. A failed memory read of the holder answers the write SLVERR and
       writes nothing, and the holder goes on with the failed copy, so the
       next read of the line refetches it.
     - Fixed, bank unit ``refetch_partial_busy``, ``refetch_busy_mem_error``,
       ``refetch_partial_snoop_data``, and ``refetch_partial_free`` for the
       free line
   * - G8
     - Core 0 owns X, clean in the L2 with word 6 failed, and writes back
       words 2 and 3 while a miss of core 1 evicts X. The eviction copies the
       failed row into its write-back entry and marks the entry failed, the
       WriteBack merges over that copy, and the entry, now dirty and still
       failed, is dropped and X put on the lost-line list. The written words
       are lost and later reads of X get SLVERR, although memory held the
       other words. By the RTL a full-line WriteBack is dropped the same way,
       because only snoop data clears the mark.
     - Data loss, reported
     - Memory still holds every word of a clean line, so the write-back needs
       none of the failed ones. Each write-back entry keeps a mask of the
       bytes it holds good data for: the words of its copy that decoded, and
       every byte of a merged write or of snoop data. The line is written
       with the strobes of the other bytes low, and nothing is listed lost.
       A failed copy of an L2-dirty line is still dropped and listed, unless
       writes and snoop data have covered every byte of its failed words, in
       which case it is written whole.
     - Fixed, bank unit ``refetch_victim_write`` (words outside and bytes
       inside the failed word, a WriteClean, and two merged writes),
       ``refetch_victim_full`` (full-line writes and the owner's dirty
       line), ``refetch_victim_write_error``, ``evict_dirty_failed_write``,
       ``unit victim``, ``unit axi``
   * - H1
     - Every core sends CleanShared for its own L2-dirty lines while a
       fully dirty way retires and memory takes an AW in about one cycle of
       seven (``test_retire_write_priority``, small build, seed 66). With
       every MSHR of bank 1 busy, CleanShared of ``40425740`` was NACKed
       onto the lowest busy MSHR, which was the walker's. That MSHR ended
       only after its write-back had waited behind request write-backs, and
       the walker took it again at once, while the MSHRs that freed
       meanwhile went to younger requests. The CleanShared was NACKed six
       times and got its write-back entry 630 cycles after its AR.
     - Starvation
     - A request that finds no MSHR free is marked as waiting for any MSHR,
       and in the cycle after any MSHR of the bank frees, the waiters are
       woken. A request NACKed in the cycle that P2 frees an MSHR, which P1
       cannot count yet, is marked for its wake-up when its wait reaches the
       MSHR (found by reading the RTL of the first fix). The freed MSHR is
       not kept for the woken requests, so one can still lose it and wait
       again with no bound. Keeping it for the oldest waiter needs an age
       order over every request that can wait, and WriteBack and WriteClean
       merges would still take it, so this is left open (listed in
       ``dv/known_issues.txt``).
     - Fixed for the wait on the named MSHR, ``test_mshr_full_wake`` (an
       MSHR held by a 1,200-cycle snoop answer, the late request is woken
       on it while it is busy after another MSHR frees, and waited for it
       before the fix). A probe of ``test_retire_write_priority`` on a copy
       of ``093077e``, small build, seeds 66 to 68, gave a longest wait of
       304 cycles from the first NACK. The unbounded wait is open

   * - J1
     - Core 0 may allocate only in way w of set S, where it holds Y
       UniqueDirty. It sends three full-line WriteNoSnoops to other lines
       of S and then Evict X of another bank, all on AWID 0. The fill of the
       first WriteNoSnoop evicts Y, and core 0 presents WriteBack Y on AW
       and answers the CleanInvalid with IsShared and WasUnique and no
       data. The Evict had finished at its bank but held the reserved write
       entry until its WACK, and its B waited behind the three WriteNoSnoops,
       which waited for the eviction, which waited for the WriteBack that
       could not enter.
     - Deadlock
     - Each port keeps ``WRITE_RECORDS`` write records, held from AW to WACK
       for the B order and the hold between B and WACK, apart from
       ``WRITE_BUFS`` write buffers, held only until the bank has performed
       the write. An Evict needs no buffer. Other writes may hold at most
       ``OTHER_WRITE_RECORDS`` records and ``WRITE_BUFS - 1`` buffers.
       Performed write-backs that wait for their B give their records back
       (row J4).
     - Fixed, ``test_reserved_entry_writeback`` variants 0 (Evict, then
       WriteBack) and 2 (WriteClean) on both builds, ingress unit
       ``test_blocked_id``, both failing before the fix
   * - J2
     - An unsupported write with the AWSNOOP of a WriteBack, WriteClean or
       Evict (AWBAR 01, AWSNOOP 011, no W beats) took the reserved write
       entry, because the class was taken from AWSNOOP alone, and caused
       the hang of J1 in its place.
     - Deadlock
     - The class is decided from the whole AW, so only a supported
       WriteBack, WriteClean or Evict uses the reserved part. The same
       decision chooses which write-backs a snoop answer without data waits
       for.
     - Fixed, ``test_reserved_entry_writeback`` variant 1 on both builds,
       ingress unit ``test_blocked_id``
   * - J3
     - Both cores may allocate only in way w. Lines X, Y and Z lie in one
       set, and every request is a ReadShared on ARID 0: core 0 reads X, Y,
       Z and core 1 reads Z, Y, X. A miss with no way free was woken with
       every other waiter of the set on any release, and a younger miss took
       the freed way. A filled line whose response waited behind an older
       read of the same ARID was evicted by the next miss, the
       back-invalidation discarded the unsent response, and the fills of X
       and Y undid each other while Z, which every response waited for,
       never got the way. With every way allowed and four cores reading 18
       to 34 lines of one set, reads waited thousands of cycles.
     - Livelock
     - Each bank keeps its way waiters in a queue in the order of their
       first refusal. A way that an older waiter may use is kept from
       younger requests (victim choice leaves it out), and a request whose
       free ways are all kept waits for its turn. The bound is in the
       interface specification.
     - Fixed, ``test_way_wait_order`` on both builds,
       ``test_way_wait_random`` with narrow masks on the small build and,
       with the fix of row K8, on the large build, and bank unit
       ``way_order``, all failing before the fix. The random run with every
       way allowed did not fail before the fix and stays in CI
   * - J4
     - With the records of J1, ``WRITE_RECORDS - OTHER_WRITE_RECORDS``
       write-backs of a port that are performed and wait for their B behind
       an older write of their AWID fill the reserved records. If that
       older write waits for an eviction whose victim the L1 writes back,
       and the L1 presents that WriteBack before it answers the
       back-invalidation, the WriteBack is never accepted.
     - Deadlock
     - A performed write needs only its place in the B order of its AWID.
       A WriteBack, WriteClean or Evict that the bank answers OKAY while an
       older write of its AWID waits for its B gives its record back at
       once and is counted on the record of the nearest older write of its
       AWID that still holds one. That record's B is followed by one B for
       each write counted on it. The port does not know the lines of the
       counted writes, so it holds every snoop to its core from the first
       counted B until the WACK of the last. The rule is in the interface
       specification.
     - Fixed, ``test_write_record_hang``, ``test_write_record_dirty``
       (both variants), ``test_write_record_cross``,
       ``test_write_record_snoop`` and ``test_write_record_limit`` on both
       builds, ingress unit ``test_folded_writes``
   * - J5
     - A port's request register held a WriteNoSnoop that its bank would
       not grant for want of a free write-back entry, while every entry was
       held by an eviction waiting for a WriteBack of the same port that
       was buffered behind it. The large build reaches it with eight such
       evictions from two ports. In the small build each waiting eviction
       also holds one of the eight MSHRs, so fewer evictions wait and dirty
       victims whose B is late hold the other entries.
     - Deadlock
     - Port requests other than WriteBack, WriteClean and Evict do not
       wait at the arbiter for an entry. P1 NACKs one whose decision takes
       an entry when none is left after the one P2 may take, and the bank
       wakes it on MSHR 0 in any cycle in which an entry is free, so the
       WriteBacks behind it reach the bank. Entries are freed without any
       port request, because an eviction's entry waits only for its snoop
       answers, those wait only for WriteBacks, and WriteBacks never take
       an entry. The NACK gives up a reservation of the request's line,
       since the reserved MSHR may be the one left for write-backs. Passes
       and walker work wait for entries at the arbiter, which counts one
       for the operation in P1 if it may take one, and when that operation
       alone keeps them out the ports get no grant for a cycle. Neither the
       wait of a port request nor that of a pass has a bound, because a
       port request decided in P1 can take a freed entry first (listed in
       the README).
     - Fixed, bank unit ``held_request_writeback`` on both builds, which
       hung before the fix with the CleanShareds never granted, and
       ``test_held_request_writeback``, whose two variants hung on the large
       build before the fix with no request answered
   * - J6
     - A WriteBack with AWLEN 1 is answered SLVERR by its port, but the
       specification counted every WriteBack on AW as one that a snoop
       answered without data must wait for, so a clean owner's answer
       could wait for it forever.
     - Specification
     - Only a supported, well-formed WriteBack or WriteClean counts, as the
       RTL already did. The specification says so.
     - Fixed in the documents
   * - J7
     - The architecture freed a write buffer at the bank's answer, which
       would lose the data of a write NACKed and sent again, and the
       specification did not say that an unsupported write needs only a
       record or when ``ace_awready`` is low.
     - Documentation
     - Both documents say what the RTL does: a NACK keeps the buffer, and
       the acceptance rule is given in full.
     - Fixed in the documents
   * - J8
     - A CleanShared or CleanInvalid whose snoop brings dirty data loads the
       line into the staging register and waits there for a write-back
       entry for its clean step. The arbiter grants a write whose strobes
       leave a byte low only while the staging register is free. If every
       entry is held by an eviction waiting for a WriteBack, and each such
       WriteBack leaves a byte low itself or is buffered behind such a
       write in its port's request register, nothing moves.
     - Deadlock
     - A clean step is loaded into the staging register only while an
       entry is free. If the entries are all taken before its pass is
       granted and a write that leaves a byte low waits for the register,
       it gives the register up and is loaded again once an entry is free.
       Its line stays in the line buffer, and a blend with bytes written
       meanwhile is made again after the new load.
     - Fixed, bank unit ``held_request_staging`` on both builds, which
       hung before the fix with the first WriteNoSnoops never done
   * - K1
     - With the first way queue, core 1's ReadShared of a line being
       evicted joined the queue and kept both ways of the set, so core 0's
       WriteNoSnoop found its free way kept and waited for its turn. Three
       Evicts behind it on its AWID filled the records, and the WriteBack
       that the eviction waited for was never accepted.
     - Deadlock
     - A waiter keeps ways only while its latest NACK was for want of a
       way. Ports that also wait on the MSHR for its line are woken with
       its way waiters.
     - Fixed, bank unit ``way_evict_waiter`` (fails before the fix)
   * - K2
     - A commit that opened a way for a waiting miss did not wake it, so
       the way stayed kept and idle until an unrelated release, 20 to 60
       cycles, breaking the 16-cycle commit limit.
     - Requirement missed
     - Applying new masks or recommissioning a way wakes the way waiters
       and the requests waiting for their turn.
     - Fixed, bank unit ``way_commit_open`` (157 cycles before the fix, 7
       to 9 after)
   * - K3
     - The line filled for a read that is first in its ARID order is
       reserved for nobody once its MSHR retires, so a waiter of the set
       can evict it before the first R beat when the L1 holds RREADY low
       for a few cycles, and the read is repeated behind the other waiters.
     - Starvation
     - A read response that is ready in its slot and not behind an older
       read of its ARID waits only for the R channel, and a snoop of its
       line, the back-invalidation of an eviction included, waits for the
       RACK of the read instead of discarding the response. Only a response
       that is still behind, or one that reaches the slot in the cycle in
       which the snoop is announced, is discarded. A filled line whose
       response has reached its slot therefore stays until its read has had
       its RACK.
     - Fixed, ``test_filled_read_held`` on both builds, ingress unit
       ``test_sendable_hold``. ``test_way_wait_random`` with ``+rstall=1``
       on both builds counts the filled lines still lost before a first
       beat and no longer requires one
   * - K4
     - A miss sent back for its turn gives up its line reservation, so more
       than one transaction of another source, or of its own port, can be
       performed on the line ahead of it.
     - Specification
     - The specification states the rule as it now holds.
     - Fixed in the documents
   * - K5
     - A queued read that hit a failed clean line left the queue at the
       hit, and the refetch NACK sent it back to the end of the queue.
     - Starvation (bounded)
     - A request leaves the queue only when its outcome at P3 is final.
     - Fixed, bank unit ``way_refetch_place``
   * - K6
     - Every request waiting for its turn was woken at every serve in its
       set, so a set with 31 waiters took about 90 cycles per allocation in
       replays.
     - Performance
     - A turned request is woken only when a way it may use stops being
       kept ahead of it.
     - Fixed, bank unit ``way_turn_wakes`` (at most one wake-up per
       allocation)
   * - K7
     - The documents did not say what ends a wait, that a turn counts as a
       refusal, or how many requests the queue holds.
     - Documentation
     - The architecture and the specification say so.
     - Fixed in the documents
   * - K8
     - ``test_way_wait_random`` on the large build, seed 33, with two to
       four allowed ways per core out of four. Core 0's read of line
       ``3009e3c0`` (slot 2) took way 15 at cycle 2620 and filled it, but
       its response waited behind the core's older read of ``3012e3c0``,
       whose own repeats had put it behind slot 2 in the queue. Core 0's
       younger read of ``300da3c0`` evicted the line at cycle 2742, the
       response was discarded, and the repeat joined the queue at the back
       with 26 waiters ahead. From then on it was the oldest read of its
       ARID, and the core's younger reads took its two ways at cycles 2838,
       3196 and 3364. 55 of the set's 92 allocations went to reads behind an
       older read of their ARID, and all 89 discarded responses were theirs.
     - Livelock or starvation
     - A read is behind while an older read of its ARID has not presented
       its first R beat. The bank performs a behind read only if it hits
       and needs one pass with no snoop and no allocation, and otherwise
       sends it back with ``RSP_BEHIND``, which leaves no place on the
       line, no way and no reservation. The port parks it until it is no
       longer behind and then sends it again, so a read that cannot send
       its data never takes a line, a snoop or a way that an older read of
       its ARID needs. The way queue has no rules of its own for such
       reads.
     - Fixed, ``test_behind_livelock``, ``test_behind_random``,
       ``test_behind_miss_fill``, ``case_behind_read_livelock``,
       ``case_behind_read_unique``, ``case_behind_read_busy_line`` and
       ``test_way_wait_random`` with narrow masks on both builds, bank unit
       ``read_behind``, ``way_order`` and ``random_same_id``, and the
       ingress unit test. The reads run of ``test_behind_random`` fails on
       the small build, because no read waits there for a way with a
       younger read of its ARID behind it, which the test requires
   * - L1
     - After a counted B every snoop to its core waits until the WACK of
       the last counted B of the group. When writes with writes counted on
       them are answered back to back, each new group of counted B can start
       before a waiting snoop is tried again, so the snoop, and the
       transaction that needs it, waits for as long as such writes keep
       coming.
     - Starvation
     - While a snoop to the core waits on that hold, no further write with
       writes counted on it starts its B until a snoop to the core has been
       tried again. A snoop therefore waits at most for the counted B
       already sent and their WACK. The rule is in the interface
       specification.
     - Fixed, ingress unit ``test_folded_writes`` (the B of a second write
       with a count waits until a held snoop has gone out) and the cover
       point ``fl2_ingress_write_cov.cover_count_waits_snoop``
   * - L2
     - A count could lose B in two ways. A record with writes counted on it
       can itself be a performed write-back that is counted on the record
       ahead of it, and a record could be freed before the B of the writes
       counted on it were sent. In both cases those writes would never get
       their B, and the L1 would wait for them forever.
     - Hang
     - The count moves with the record when the record is counted on the
       one ahead, and a record is freed at the WACK of its last counted B.
     - Fixed, ingress unit ``test_folded_writes`` (an Evict with writes
       counted on it is counted on the WriteNoSnoop ahead, and every write
       gets one B and one WACK), and the assertion ``writes_conserved`` of
       the write checker in every test, which requires the open writes of
       a port to equal its records before their B, plus the counted writes,
       plus the B that wait for their WACK
   * - L3
     - The count of a record was sized by the number of lines in the L2.
       Counted write-backs need not stay in the L2, so while the write ahead
       of them waits, more of them than that can be counted and the count
       could saturate, losing B.
     - Hang
     - The count has the width of a line address. The write checker
       asserts that no count reaches its largest value
       (``count_not_saturated``) and that no fold would make one reach it
       (``fold_fits``).
     - The two assertions in every test. No test comes near the largest
       value, so they check the width only
   * - L4
     - A WriteBack or WriteClean whose strobes fall inside a failed word of
       an L2-dirty line was answered SLVERR. Only a write-back answered OKAY
       is counted on the record ahead, so such write-backs kept their
       records behind a waiting WriteNoSnoop of their AWID. Enough of them
       could fill the records kept for their class, and the WriteBack of the
       victim that the WriteNoSnoop waited for was then refused again, as in
       row J4.
     - Deadlock
     - A WriteBack, WriteClean or Evict is always answered OKAY, because the
       L1 has given up its copy and can do nothing with an error. The error
       log, the interrupt and the failed line stay as before, and such a
       write still writes nothing. Its line goes on the bank's lost-line
       list, so that later reads of it fail even after a full-word write
       covers the failed word. The bank checker asserts that no response to
       these requests carries an error and that a dropped write-back's line
       is listed.
     - Fixed, ``test_writeback_failed_word`` and bank unit
       ``write_back_failed`` and ``refetch_busy_mem_error``
   * - L5
     - A miss behind an older read of its ARID is sent back, so misses of
       one ARID are serialised. Each starts its memory read only after the
       older read has presented its first beat, and a core that streams
       misses on one ARID gets one fill at a time.
     - Performance
     - No change. Only performance suffers, and no target is stated for
       misses on one ARID.
     - ``test_behind_miss_fill`` checks that such a miss is not read from
       memory before the older read offers its first beat.
       ``test_stream_miss`` with ``+ids=one`` measures 6.42 lines per 100
       cycles on the large build, against 25.03 with ARIDs 0 to 15
   * - L6
     - A read response that reached its slot after the snoop of its line had
       been announced to the port was neither discarded nor held, because
       both are decided when the snoop is announced. The L1 could then see
       the snoop and afterwards a response that no longer reflects it.
     - Coherence violation
     - A response that arrives in the cycle of the announce is discarded and
       the read performed again. The bank's ordering of the transactions of
       a set keeps a response from arriving later than that, and the port
       checker asserts that no response reaches a slot whose line has an
       issued snoop waiting for its CR.
     - The assertion ``held_line_not_snooped`` of ``fl2_ingress_sva`` in
       every test and in the ingress unit test. No directed test aims at a
       response arriving in the cycle of the announce
   * - L7
     - A miss that is sent back to wait for its turn for a way gives up its
       line reservation, so any number of transactions of any source, its
       own port's included, can be performed on its line before it comes
       back (row K4 named more than one).
     - Specification
     - No change. The specification states the bound that holds instead.
       The waiting requests of a set take its ways in the order in which
       they were first refused one, and a request whose turn has come and
       that finds its line busy waits on the line like any other.
     - Bank unit ``way_wait_line``, where more than one read of another
       core is performed on the line while the miss waits, and the miss is
       answered within 64 cycles of the allocation of the waiter ahead of
       it
   * - L8
     - A request that waits for a write-back entry gives up any reservation
       of its line and has no order among the other such waiters, so it
       keeps no place on its line, and another request can take every freed
       entry first.
     - Starvation
     - No change in this work. The specification states that no bound is
       given, and the wait stays in ``dv/known_issues.txt``
       (``design:write_back_entry_wait_order``, row J5).
     - Open. ``test_held_request_writeback`` and bank unit
       ``held_request_writeback`` cover the wait, not its bound
   * - L9
     - A read sent back while behind is parked in its port and keeps no
       place on its line, so the rule that at most one transaction of each
       other source is performed on a line ahead of a waiting request did
       not hold for it as written.
     - Specification
     - The specification says that a parked read keeps no place on its line
       and that the rule applies to it from the time it is no longer
       behind.
     - Fixed in the documents
   * - V8
     - The walker checker compared a P2 walk outcome with the grant two
       cycles earlier through ``$past``, which reached back across a reset
       of one or two cycles during a retirement walk and fired at the first
       edge after it.
     - Checker on legal input
     - The checker keeps its own grant history, which reset clears.
     - Fixed, ``test_retire_reset_one_cycle``,
       ``test_retire_reset_two_cycles``, bank unit ``walk_reset``
   * - V9
     - The scrubber checker compared the gap between two scrub reads with
       ``SCRUB_INTERVAL`` at the second read, while the scrubber counts the
       value it loaded at the first.
     - Checker on legal input
     - The checker captures the interval at each read. The specification
       states the rule, and when an off period restarts the count.
     - Fixed, ``test_scrub_interval_change``, bank unit
       ``scrub_interval_change``
   * - V10
     - The scrubber checker failed a waiting scrub read withdrawn when the
       enable fell, which the arbiter handles because it grants from the
       request of the same cycle.
     - Checker on legal input
     - A withdrawal is allowed when the enable falls, and a read still
       offered after it is now caught.
     - Fixed, ``test_scrub_enable_toggle``, bank unit
       ``scrub_enable_toggle``
   * - V11
     - A known-issue line excused every failure of its test, so any wrong
       read, assertion or watchdog in ``test_commit_stall`` on the large
       build passed CI.
     - Check that cannot fail
     - Each line names a pattern of the first error message it excuses,
       and every other failure counts. The header check and the bank unit
       list work the same way.
     - Fixed, checked with made-up logs of each kind of failure
   * - V12
     - The write record checker compared ``hold_all`` in the first cycle
       after a reset with its value from before it (``$fell`` and
       ``$rose``), because the cycle after the low edge already has
       ``rst_n`` high. A one-cycle reset while the B responses of counted
       writes were due fired ``hold_all_falls_after_wack``. Nine more
       properties and covers in the lost list, way walker, ingress, snoop
       port and register checkers and the two cover modules read the
       previous cycle the same way, and passed only because the values
       they watch reset to 0.
     - Checker on legal input
     - Each of these checks skips the first cycle after a reset through a
       flop that records the reset at the previous edge. Checks whose
       attempt starts at the earlier cycle (``|=>``) are disabled by the
       reset already and are unchanged. The slot ages of the ingress
       checker and the victim hit history of the bank unit testbench are
       cleared by reset.
     - Fixed, ``test_reset_counted_b`` (``+at=b`` and ``+at=trail``, both
       builds), which fails before the fix, and ``uc1_reset_short``

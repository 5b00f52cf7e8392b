=============
Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan. They worked concrete cases through
the plan and reported each fault with its failing case. A second review of the
same plan added cases R2-1 to R2-5, and a review of the watchdog's clear rules,
with the requirements and the interface specification only, added R3-1 to
R3-8. The plan of the later features (jets, HT and MHT, track-only MET) was
reviewed in the same way and added DR-15 to DR-20. The specification of the
HT and MHT was reviewed, with the requirements, the plan and the
specification only, before its RTL was changed, and added R4-1 to R4-5, and
the specification of the track-only MET was reviewed in the same way and added
R5-1 to R5-3. The plan of the isolation sums and the top-N output was
reviewed and added DR-21 to DR-24, and the specification of the isolation sums
was reviewed, with the requirements, the plan and the specification only,
before its tests were run, and added R6-1 to R6-4. The specification of the
top-N output was reviewed in the same way and added R7-1 to R7-3. The plan of
the hadronic tau candidates was reviewed and added DR-25 to DR-28, and the
plan of the jet energy calibration was reviewed with the specification's
bank, register, jet, HT, cascade, record and schedule sections and added
DR-29 to DR-33. The table gives each case, its severity,
the fix that the specification now carries, and the test or run that covers
it. A test is named by its folder under ``dv/units/`` or by its top-level test
name (``make test`` runs both), and a proof by its folder under ``formal/``
(``make formal``).

.. list-table::
   :header-rows: 1
   :widths: 7 35 9 30 19

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - At full occupancy, loading 40 clusters two per cycle and streaming 48
       tracks takes 68 cycles per 64-cycle slot, so the first track of one
       event meets the last clusters of the one before.
     - serious
     - Shadow registers in every distance and muon unit, swapped in one
       cycle at the first track; linked sums copied out at the last track.
     - ``ym_pf_link`` (back-to-back full events), ``clean_full``
   * - DR-02
     - An event's candidate fields live only in its collection bank and the
       linker, which later events overwrite before the event's record is
       emitted.
     - serious
     - Double-buffered candidate buffer filled from the track stream and the
       linker's bundle.
     - ``ym_pu_weight`` (back-to-back events), ``clean_full``
   * - DR-03
     - A neutral with no vertex track in its cone has a pile-up sum of 0, for
       which the log2 index is undefined and wraps.
     - serious
     - A sum of 0 or below the lowest bin uses index 0, above the top bin 255.
     - ``ym_pu_weight``
   * - DR-04
     - A track that claims a muon appears in its charged slot and in the muon
       slot, so its momentum enters the sums twice.
     - serious
     - The claiming track's charged slot is an empty candidate flagged as
       claimed.
     - ``ym_pf_link``, ``ym_pu_weight``
   * - DR-05
     - Under a 70-cycle stall, a record's sums beat leaves after the next
       event's MET has overwritten the only sums register.
     - serious
     - Three sums and status register sets indexed like the record slots.
     - ``ym_out_pack`` (70-cycle stall)
   * - DR-06
     - A link repeats a good frame inside one window, both headers are
       accepted, and objects are counted twice or land in another event.
     - serious
     - The first header of a link in a window is its frame; later ones are
       duplicates, dropped and counted.
     - ``ym_event_align``, ``fault_duplicate``
   * - DR-07
     - A consumer that holds ``tready`` low for long has no defined outcome
       for the records whose storage is reclaimed.
     - serious
     - Stall budget in the specification; cut a started record, drop an
       unstarted one and count it; random stalls stay at or below 10%.
     - ``ym_out_pack`` (long stall), ``backpressure_cut``
   * - DR-08
     - In a chain of eight, every instance closes its cascade window at the
       same time, so one faulty partial makes all later ones late.
     - serious
     - Window closes at C + W + 3k with chain position k; one early partial
       is held.
     - ``ym_sum_tree`` (chain of eight), ``cascade_chain``, proof ``sum_tree``
   * - DR-09
     - A timer that runs from reset has no tie to the links, so an instance
       reset alone never sees headers in its windows again.
     - serious
     - Shared ``slot_sync_i``; the timer starts at the first sync after
       enable; a sync at another phase is flagged and ignored.
     - ``ym_ctrl``, ``ym_top_regs``, proof ``slot_timer``
   * - DR-10
     - Enable is a static register, so the block can only be stopped by a
       reset.
     - minor
     - Enable is always writable and takes effect at the next phase 0.
     - ``ym_ctrl``, ``ym_top_regs``
   * - DR-11
     - A bank switch that ends when the switching event is read out lets
       software rewrite the old bank while earlier events still read it.
     - minor
     - The switch stays pending until the switching event's record is
       released.
     - ``ym_ctrl``, ``ym_top_regs``
   * - DR-12
     - A header with a count over the link cap ends after the earliest
       read-out, so its outcome depends on L and on its phase.
     - minor
     - A count over the cap drops the contribution whatever the timing.
     - ``ym_link_rx``, ``ym_event_align``, ``fault_overcap``
   * - DR-13
     - With one weight-table read per cycle, a beat of two neutrals takes two
       cycles and the candidate stream needs 68 cycles.
     - minor
     - Beat k pairs charged slot k with neutral slot k or muon slot k - 40.
     - ``ym_pu_weight`` (beat pairing)
   * - DR-14
     - A weight of 255/128 makes the weighted pT 15 bits wide and overflows
       the chain's sums.
     - minor
     - Table values above 128 are clamped at lookup.
     - ``ym_pu_weight``
   * - R2-1
     - One link running one event behind captures the lock for good, and the
       five healthy links are dropped.
     - serious
     - Lock by the majority of good frames; relock when more links agree on
       another number than match for ``RELOCK`` slots.
     - ``ym_event_align`` (majority lock), ``fault_lock_majority``
   * - R2-2
     - A watchdog clear removes every token in flight, so the next slot
       misses again and the block never recovers.
     - serious
     - After a clear at T, tokens are predicted only for read-outs that start
       at T - 1 or later, and tokens in cycle T are not checked.
     - ``ym_ctrl`` (no retrigger), ``watchdog_repeat``, ``watchdog_lost_token``
   * - R2-3
     - Disabling and re-enabling while records are in flight restarts the
       timer on another phase, and a write of L moves the release of events
       already started.
     - serious
     - ``STATUS.busy`` until the last active slot's record has left; static
       writes refused and the timer restart delayed while busy.
     - ``ym_ctrl``, ``ym_top_regs``
   * - R2-4
     - A switch named for an event number that is never read out stays
       pending until the number wraps.
     - minor
     - Switch at the first event at or after E, modulo 2^16; a disable
       completes a pending switch once the block is idle.
     - ``ym_event_align``, ``ym_ctrl``, ``commit_slot``
   * - R2-5
     - Objects of frames that outlast their read-out, or of rejected frames,
       fall in no record, so used plus dropped cannot equal received.
     - serious
     - Such objects are attributed, as received and dropped, to the next
       event read out after they arrive.
     - ``ym_event_align`` (accounting); every top-level test checks received = used + dropped
   * - R3-1
     - A record released at T whose window is still open gets its sums
       token after T, which is no longer predicted, so the clear causes the
       next one.
     - serious
     - At T the sum tree and the MET unit drop every event they hold, and a
       record released at or before T without its sums carries
       ``sums_lost``.
     - ``ym_sum_tree``, ``ym_out_pack``, ``watchdog_lost_token``
   * - R3-2
     - The sum tree token of the head comes at C + 2, after its window has
       closed, so a rule that asks for an open window clears every slot.
     - serious
     - The token is predicted once in C + 2 to close + 2, and at C + 2 for
       the head and for unlocked events.
     - ``ym_ctrl`` (merge window), every top-level test (no clear in clean
       traffic)
   * - R3-3
     - The schedule gave the MET at close + 24 while the watchdog predicts it
       22 cycles after the sum tree token.
     - serious
     - One rule: sum tree token + 22, at most close + 24.
     - ``ym_ctrl`` (MET timing), ``cascade_chain``
   * - R3-4
     - If the packer's token meant the first offer on the bus, a legal stall
       would be a miss.
     - serious
     - The token refers to the release time, whatever the bus does.
     - ``watchdog_backpressure``, ``backpressure_cut``
   * - R3-5
     - Dropping every word a unit receives in T would also drop word 0 of the
       read-out that starts at T, and link words and partials arriving then.
     - serious
     - Only the tokens and data of lost events are dropped. Link words and
       partials in T are taken as usual.
     - ``ym_event_align`` (clear at the read-out edges), ``watchdog_lost_token``
   * - R3-6
     - An event lost at one clear is still in flight at the next, so its
       objects would be counted and carried twice.
     - serious
     - An event is lost at most once. Carried objects move on unchanged.
     - ``ym_ctrl`` (two clears), ``watchdog_repeat``
   * - R3-7
     - The objects of an unfinished over-cap frame would count as ``STALE``
       at T and as ``OVERCAP`` at the frame's end.
     - minor
     - Objects that the status already counts as dropped at the read-out keep
       their own reason.
     - ``ym_ctrl`` (accounting)
   * - R3-8
     - Normal records do not return within P of the clear when the read-out
       start is not at phase 0 or 63.
     - minor
     - The specification gives P - 1 to P + 62 cycles.
     - ``watchdog_extra_token`` (L = 446), ``watchdog_lost_token``
   * - DR-15
     - A 55-beat record is held in its storage slot from R + 160 to about
       P + 91, past the 192-cycle reuse of three slots, so a 10% random
       consumer would cut records.
     - serious
     - Four record slots and four sets of the registered beats. A record of
       55 beats may take 69 stall cycles in a burst and 9 per slot (the
       specification's Backpressure section gives the arithmetic).
     - ``backpressure_budget``, ``backpressure_cut``, ``throughput``,
       ``ym_out_pack`` (deadline), formal ``out_pack``
   * - DR-16
     - A jet with pT, eta, phi, count, flags, px and py needs about 93 bits
       and does not fit a 64-bit record jet.
     - serious
     - The record jet carries pT (saturating, with ``pt_ovf``), seed eta and
       phi, member count and the saturated-member flag. The exact pT, px and
       py stay on an internal port.
     - ``ym_jet_cluster`` (exact port, saturation), ``jets_saturated``
   * - DR-17
     - The jet loop starts at R + 184, before the px and py of beat 47 arrive
       at R + 207, so sums taken as each mask is ready would read capture
       entries of an older event.
     - serious
     - The eight claim masks are held and the px and py sums start after the
       last capture write, with an assertion.
     - ``ym_jet_cluster`` (assertion, back-to-back events), ``jets_random``
   * - DR-18
     - Moving P to 288 drops 352 to 355 from the legal latency range and
       needs a 10-bit ``LATENCY``.
     - minor
     - P = 284, so L is 352 to 508 in nine bits. ``CASCADE_WINDOW`` is at
       most 35, which keeps the MET and MHT ahead of their beats.
     - ``latency_min`` (352), ``latency_max`` (508), ``ym_ctrl`` (range
       refusal), ``chain_mixed_latency``
   * - DR-19
     - A track outside the vertex window that claims a muon would add a
       pile-up track to the track-only MET.
     - minor
     - Every candidate carries a ``vertex`` bit, set on a claimed muon only
       when its track passes the vertex window, and the track sums take only
       candidates with that bit.
     - ``ym_pu_weight`` (claimed muons at the window edges), ``trkmet_pileup``,
       record check of every test
   * - DR-20
     - If the jet token came when the loop stops, its cycle would vary with
       the data. A seed setting or cone of 0 lets a seed that never claims
       itself be picked eight times.
     - minor
     - The loop always runs eight iterations and the jets leave at R + 248.
       The seed always joins and is claimed, and both settings are at
       least 1.
     - ``ym_jet_cluster`` (token offset, extreme settings),
       ``jets_settings`` (range refusal), formal ``jet_cluster``
   * - R4-1
     - An upset removes the jets of an event whose record is released by the
       clear. Its partial leaves before the clear with whatever HT the sum
       tree holds, and no flag tells the instances down the chain.
     - serious
     - The sum tree takes local HT sums only from the jets of the event's own
       slot in their cycle. Without them the local HT sums are zero and the
       transfer and the record carry ``incomplete``.
     - ``ym_sum_tree`` (missing jets), ``watchdog_lost_token``
   * - R4-2
     - The default read-out offset was still given as D = 128.
     - minor
     - D = L - P = 100 by default.
     - ``clean_random`` (default latency)
   * - R4-3
     - The statement that HT sums never exceed the candidate sums holds for
       HT but not for the HT px and py, for example when the eta cut keeps
       only one of two back-to-back jets.
     - minor
     - The bound is stated per sum as the sum of the candidates' magnitudes,
       which still fits the widths over eight instances.
     - ``chain_saturated``, ``ht_mht_edges``
   * - R4-4
     - The MHT vector enters the magnitude pipeline one cycle after the MET,
       one cycle past the hold of the merged sums that the schedule gave.
     - minor
     - The hold is 250 to 309, inside the 64-cycle reuse.
     - ``ym_met_mag`` (back-to-back reports)
   * - R4-5
     - ``COMMIT`` lies between the two new banked registers, so a driver that
       writes in address order commits before ``HT_JET_ETA`` and is refused.
     - minor
     - The register map says that ``COMMIT`` is written after every banked
       register and table word of the new setting.
     - ``ht_mht_switch``
   * - R5-1
     - An instance whose vertex link fails uses ``DEFAULT_Z0``, so its track
       sums select the wrong tracks. The instance's own record shows
       ``vtx_missing``, but the chained track MET of the last instance carries
       no flag for it. The MET has had the same gap through the charged
       weights since release 1.0.
     - minor
     - The cascade transfer carries ``vtx_missing``, merged like
       ``incomplete``, and the sums beat reports it as ``chain_vtx_missing``.
     - ``ym_sum_tree`` (chain vertex flag), ``chain_vtx_missing``
   * - R5-2
     - An upset removes the jets, the clear comes at the event's release, and
       the event's window is still open then. One sentence said the event
       still sends its partial, the Clear section says the sum tree drops it.
     - serious
     - The partial is sent only if the sum tree forwarded it before the
       clear, as the Clear section says.
     - ``watchdog_lost_token``
   * - R5-3
     - A lost jets token sets ``incomplete``, which covers every set of the
       transfer, while its meaning said only that a partial was left out.
     - minor
     - The meaning of ``incomplete`` now names the lost jets too. A flag per
       set was not added.
     - ``ym_sum_tree`` (jets dropped), ``watchdog_lost_token``
   * - DR-21
     - A watchdog clear after an event's top-N record has left would have to
       send that record empty, and a sorter reset could drop the top-N
       ``tvalid`` within a record.
     - serious
     - Each stream keeps its own loss point. A clear frees only the top-N
       lists of lost events whose top-N release time is after it, and a
       top-N record released at or before the clear is sent unchanged.
     - ``ym_topn`` (clears at every offset around the release),
       ``topn_watchdog``
   * - DR-22
     - An isolation mask summed through the px and py trees at R + 188 would
       read px and py that are still being written, and would fire the jet
       unit's rule against early reads on every locked event.
     - minor
     - Isolation masks enter only the pT tree, which is complete at R + 184.
       The px, py and member-count trees sum jet masks only, from R + 208,
       and the assertion keeps that rule for jet masks.
     - ``ym_jet_cluster`` (isolation beside full jet loops), ``iso_random``
   * - DR-23
     - Isolation requests issued late in the jet loop would read a seed set
       that the next event's capture, from R + 200, has already overwritten.
     - minor
     - All eight requests are issued from R + 188 to R + 196, before the next
       capture starts, and the schedule's hold table lists the seed set.
     - ``ym_jet_cluster`` (back-to-back events), ``iso_random``,
       ``throughput``
   * - DR-24
     - With saturated pT on every object the top-N record would list 16
       candidates at 16383 with nothing to mark them as saturated.
     - minor
     - The top-N entry carries ``sat``.
     - ``topn_saturated``, ``chain_saturated``
   * - DR-25
     - With L = 384 and R at phase 36, an upset removes event s's jets at
       R + 248 and the clear lands at R + 284, the release cycle, so record s
       is kept. Zeroing the tau beat only for empty, unlocked and cleared
       events would send the tau beat that storage label s still holds from
       event s - 4.
     - serious
     - The tau beat is also zero in a record whose jets never reached the
       packer, as the isolation beat is.
     - ``ym_out_pack`` (jets lost before a kept release), ``tau_watchdog``
   * - DR-26
     - A commit naming event s + 1 sets ``TAU_ISO_REL`` from 128 to 0. Event
       s + 1's weight token at R + 200 would reload the jet unit's settings
       before event s's photon pT and isolation product are formed, so event
       s's tau (pT 400, iso 100) would be reported not isolated.
     - serious
     - The three tau settings are copied with the loop's settings when the
       loop starts and held until the taus are final. The schedule's hold
       table lists them.
     - ``ym_jet_cluster`` (settings changed in the next event's bank),
       ``tau_switch``
   * - DR-27
     - A tau seed read at R + 200 would break the isolation unit's set-held
       assertion and its elaboration check that every request ends before
       R + 200, on every event, although the data read in R + 200 is still
       this event's.
     - minor
     - The seed set's hold is restated as ending at R + 200, the cycle at
       whose end the next event's first seed is written, and both checks
       moved to the last read.
     - formal ``jet_iso`` (every seed read by R + 200, with a cover of the
       last read beside the next weight token), ``ym_jet_cluster`` (the next
       event's first tau seed in slot 0, one slot behind)
   * - DR-28
     - At 57 beats a consumer that stalls at random on 10% of cycles averages
       6.3 stall cycles per record against 7 per slot, and in 10,000-slot
       runs some reach the 67-cycle burst budget and cut a record.
     - minor
     - Long random runs stall at most 8% of cycles. Short runs may keep 10%.
     - ``throughput``, ``backpressure_budget``
   * - DR-29
     - Eight chained instances, each with every candidate at pT 16383 in one
       cone and every factor at 4095, have a local HT of 6,289,536 each. In
       24 bits the merged HT saturates from the third instance on, and the
       last one reports 16,777,215 for 50,316,288. With the candidates at a
       phi of 30 degrees the merged px saturates at chain position 3 and py at
       position 5, and the MHT angle moves from 30 toward 45 degrees off the
       x axis.
     - serious
     - HT is 26 bits unsigned and the MHT components 27 bits signed in the
       cascade partial, the merge and the magnitude pipeline, and none of them
       saturates. Only the record's merged HT fields saturate, and
       ``ht_saturated`` now means that one of them did.
     - ``ym_sum_tree`` (HT partials past 24 and 25 bits), the top-level
       calibration tests with a cascade partial merged into saturated record
       HT fields (``c_ht_saturated_chain_sum``). The chain of eight with
       every factor at 4095 is not built, see the README's known issues.
   * - DR-30
     - A commit for event E flips the active bank at E's read-out, while
       event E - 1 still looks up the old bank until R_E + 173. A lookup that
       followed the staging pointer, or a refused APB read that still enabled
       the one-port RAM in that window, would give event E - 1 a wrong factor
       without a flag.
     - serious
     - A lookup reads the RAM of its own event's bank. The APB port enables a
       table RAM only for an access that is not refused, never while a switch
       is pending, and the switch stays pending past E - 1's last lookup. An
       assertion checks that no table RAM is enabled by both in a cycle.
     - ``jcal_switch``, the assertion in ``ym_jet_calib``
   * - DR-31
     - With calibration off and three jets, the rule that the factor field
       holds 1024 with calibration off and the rule that a missing jet is all
       zero disagree for jets 3 to 7. The jet words
       are not those of release 1.6, because the factor field holds 1024. A
       jet with factor 0 ties at pT 0 with a jet whose small pT rounds to 0,
       so it does not simply sort last.
     - minor
     - A missing jet is all zero whatever the enable. With calibration off
       the jet values, the order and the HT and MHT sums equal the
       uncalibrated ones, and the jet words differ only in the factor field.
       A jet of calibrated pT 0 follows the sort's tie rule.
     - ``jcal_edges``, ``jcal_off``
   * - DR-32
     - A read path that registers the select in the setup phase and the data
       in the access phase returns each register one cycle late. A read of
       ``SLOT_COUNT`` with its setup phase at phase 63 of slot n returns
       n + 1.
     - minor
     - Every candidate read word is formed in parallel and the decoded
       address selects one in front of the read flop. Only the table words
       join in the access phase.
     - ``jcal_apb``, ``ym_ctrl`` (reads across phase 63)
   * - DR-33
     - The fixed schedule reads the table for all eight jets of every event
       even with ``JET_CAL_ENABLE`` clear, so the four-state runs read
       unwritten RAM after reset.
     - minor
     - The lookup's RAM enable is gated by the event's ``JET_CAL_ENABLE``.
     - ``ym_jet_cluster`` in the four-state simulator, and the assertion that
       no lookup reads a table while the enable is clear
   * - R6-1
     - "Released" meant the first offer of a record in one section and its
       release time in others. With a dropped switching record, the first
       reading leaves the bank switch pending, and every bank write refused,
       for as long as the block runs.
     - serious
     - A record is released when its release time, slot start + L, comes,
       whether it is then sent, delayed, cut or dropped. The bank switch
       completes at that time. This is what the design already did.
     - ``ym_ctrl`` (switch at the release of the switching event),
       ``watchdog_switch``, ``bank_switch_drop`` (switching record dropped,
       and cut)
   * - R6-2
     - The cascade port table said that ``vtx_missing`` and the saturation
       flags cover every instance up the chain, but a partial left out as late
       takes its flags with it.
     - minor
     - The flags cover the sender and the partials merged on the way, and
       ``incomplete`` tells that the rest is unknown.
     - ``chain_vtx_missing``
   * - R6-3
     - The reduced build was mentioned but its caps were not given, so a frame
       of 12 tracks could be read as good (and cut to 8 by the sort) or as
       over the link cap.
     - minor
     - The specification gives the reduced build's collection and link caps.
     - ``reduced_fault_overcap``
   * - R6-4
     - The largest dR2 (2 x 511^2 = 522242) needs 19 bits. Cut to 18 bits, a
       candidate at deta = dphi = 400 would pass a cone of 65536.
     - minor
     - The specification states the 19-bit range. The distance units add the
       squares in 19 bits.
     - ``ym_jet_cluster`` (random and clamped distances), ``iso_random``
   * - R7-1
     - The top-N cut and drop were tied to the list being "needed", which is
       undefined when slot s + 2 is lost, unlocked or inactive, so a stalled
       top-N record could be cut, sent whole, or cut much later.
     - serious
     - The list of slot s stays in buffer slot count mod 2 through a clear,
       and the check is made from 126 cycles after the release time, once
       slot s + 2 is active, whatever its event.
     - ``ym_topn`` (lost and inactive slot s + 2), formal ``topn``
   * - R7-2
     - When an upset removes the token of an event whose top-N release comes
       before the clear, its buffer still holds the list of slot s - 2, which
       could be sent under slot s's header.
     - serious
     - A top-N record whose list was not written at R + 208 is sent empty.
     - ``ym_topn`` (beats without a token)
   * - R7-3
     - The clear rule freed the list of every event released after T, which
       would empty the top-N record of an event read out at T - 1.
     - minor
     - Only lost events' lists are freed.
     - ``topn_watchdog``

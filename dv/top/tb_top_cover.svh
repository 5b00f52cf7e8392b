// Cover points of the top-level testbench

  // Cover points, set by the model and the scoreboard one cycle earlier

  // Corner cases of the requirements
  c_seam_dr2 :
  cover property (@(posedge clk) cover_hit[CovSeamDr2]);
  c_seam_quadrant :
  cover property (@(posedge clk) cover_hit[CovSeamQuadrant]);
  c_lost_trailer_merge :
  cover property (@(posedge clk) cover_hit[CovLostTrailerMerge]);
  c_silent_resume_mid_frame :
  cover property (@(posedge clk) cover_hit[CovSilentResumeMidFrame]);
  c_saturated_event :
  cover property (@(posedge clk) cover_hit[CovSaturatedEvent]);
  c_saturated_chain_sum :
  cover property (@(posedge clk) cover_hit[CovSaturatedChainSum]);
  c_commit_in_named_slot :
  cover property (@(posedge clk) cover_hit[CovCommitInNamedSlot]);
  c_commit_late :
  cover property (@(posedge clk) cover_hit[CovCommitLate]);

  // Frame faults and drop reasons
  c_drop_crc :
  cover property (@(posedge clk) cover_hit[CovDropCrc]);
  c_drop_short :
  cover property (@(posedge clk) cover_hit[CovDropShort]);
  c_drop_long :
  cover property (@(posedge clk) cover_hit[CovDropLong]);
  c_drop_timeout :
  cover property (@(posedge clk) cover_hit[CovDropTimeout]);
  c_drop_overcap :
  cover property (@(posedge clk) cover_hit[CovDropOvercap]);
  c_drop_skipped :
  cover property (@(posedge clk) cover_hit[CovDropSkipped]);
  c_drop_stale :
  cover property (@(posedge clk) cover_hit[CovDropStale]);
  c_drop_duplicate :
  cover property (@(posedge clk) cover_hit[CovDropDuplicate]);
  c_drop_window :
  cover property (@(posedge clk) cover_hit[CovDropWindow]);
  c_drop_incomplete :
  cover property (@(posedge clk) cover_hit[CovDropIncomplete]);
  c_drop_range :
  cover property (@(posedge clk) cover_hit[CovDropRange]);
  c_drop_cut :
  cover property (@(posedge clk) cover_hit[CovDropCut]);
  c_drop_saturated :
  cover property (@(posedge clk) cover_hit[CovDropSaturated]);
  c_drop_cap :
  cover property (@(posedge clk) cover_hit[CovDropCap]);
  c_drop_garbage :
  cover property (@(posedge clk) cover_hit[CovDropGarbage]);
  c_drop_silent :
  cover property (@(posedge clk) cover_hit[CovDropSilent]);

  // Records cut and dropped
  c_record_cut :
  cover property (@(posedge clk) cover_hit[CovRecordCut]);
  c_record_drop :
  cover property (@(posedge clk) cover_hit[CovRecordDrop]);

  // Design review cases
  c_dr01_linker_overlap :
  cover property (@(posedge clk) cover_hit[CovDr01LinkerOverlap]);
  c_dr02_cand_buf_overlap :
  cover property (@(posedge clk) cover_hit[CovDr02CandBufOverlap]);
  c_dr03_zero_pu_sum :
  cover property (@(posedge clk) cover_hit[CovDr03ZeroPuSum]);
  c_dr04_claimed_track :
  cover property (@(posedge clk) cover_hit[CovDr04ClaimedTrack]);
  c_dr05_sums_after_next_met :
  cover property (@(posedge clk) cover_hit[CovDr05SumsAfterNextMet]);
  c_dr08_faulty_partial_in_chain :
  cover property (@(posedge clk) cover_hit[CovDr08FaultyPartialInChain]);
  c_dr09_sync_off_phase :
  cover property (@(posedge clk) cover_hit[CovDr09SyncOffPhase]);
  c_dr10_disable_mid_slot :
  cover property (@(posedge clk) cover_hit[CovDr10DisableMidSlot]);
  c_dr11_bank_write_pending :
  cover property (@(posedge clk) cover_hit[CovDr11BankWritePending]);
  c_dr12_overcap_past_readout :
  cover property (@(posedge clk) cover_hit[CovDr12OvercapPastReadout]);
  c_dr13_muon_beats :
  cover property (@(posedge clk) cover_hit[CovDr13MuonBeats]);
  c_dr14_weight_clamp :
  cover property (@(posedge clk) cover_hit[CovDr14WeightClamp]);
  c_r2_1_relock :
  cover property (@(posedge clk) cover_hit[CovR21Relock]);
  c_r2_2_watchdog_recovery :
  cover property (@(posedge clk) cover_hit[CovR22WatchdogRecovery]);
  c_r2_3_static_write_busy :
  cover property (@(posedge clk) cover_hit[CovR23StaticWriteBusy]);
  c_r2_4_commit_unread_event :
  cover property (@(posedge clk) cover_hit[CovR24CommitUnreadEvent]);
  c_r2_5_late_objects :
  cover property (@(posedge clk) cover_hit[CovR25LateObjects]);

  // HT sums through the chain, and the stall budget
  c_ht_saturated_chain_sum :
  cover property (@(posedge clk) cover_hit[CovHtSaturatedChainSum]);
  c_ht_saturated_apart :
  cover property (@(posedge clk) cover_hit[CovHtSaturatedApart]);
  c_mht_ovf :
  cover property (@(posedge clk) cover_hit[CovMhtOverflow]);
  c_stall_at_budget :
  cover property (@(posedge clk) cover_hit[CovStallAtBudget]);
  c_trailer_at_check :
  cover property (@(posedge clk) cover_hit[CovTrailerAtCheck]);
  c_stall_check_late :
  cover property (@(posedge clk) cover_hit[CovStallCheckLate]);

  // Vertex bit and track sums
  c_muon_claimed_vertex :
  cover property (@(posedge clk) cover_hit[CovMuonClaimedVertex]);
  c_muon_claimed_off_vertex :
  cover property (@(posedge clk) cover_hit[CovMuonClaimedOffVertex]);
  c_trk_saturated_upstream :
  cover property (@(posedge clk) cover_hit[CovTrkSaturatedUpstream]);
  c_trk_saturated_chain_sum :
  cover property (@(posedge clk) cover_hit[CovTrkSaturatedChainSum]);
  c_trkmet_ovf :
  cover property (@(posedge clk) cover_hit[CovTrkMetOverflow]);

  // Isolation seeds, sums and the em bit
  c_iso_electron :
  cover property (@(posedge clk) cover_hit[CovIsoElectron]);
  c_iso_photon :
  cover property (@(posedge clk) cover_hit[CovIsoPhoton]);
  c_iso_tau :
  cover property (@(posedge clk) cover_hit[CovIsoTau]);
  c_iso_ovf :
  cover property (@(posedge clk) cover_hit[CovIsoOverflow]);
  c_iso_quota_electron :
  cover property (@(posedge clk) cover_hit[CovIsoQuotaElectron]);
  c_iso_quota_photon :
  cover property (@(posedge clk) cover_hit[CovIsoQuotaPhoton]);
  c_iso_quota_tau :
  cover property (@(posedge clk) cover_hit[CovIsoQuotaTau]);
  c_iso_seed_threshold :
  cover property (@(posedge clk) cover_hit[CovIsoSeedThreshold]);
  c_iso_inner_edge :
  cover property (@(posedge clk) cover_hit[CovIsoInnerEdge]);
  c_iso_cone_edge :
  cover property (@(posedge clk) cover_hit[CovIsoConeEdge]);
  c_iso_seam :
  cover property (@(posedge clk) cover_hit[CovIsoSeam]);
  c_iso_inner_past_cone :
  cover property (@(posedge clk) cover_hit[CovIsoInnerPastCone]);
  c_em_charged :
  cover property (@(posedge clk) cover_hit[CovEmCharged]);
  c_em_neutral :
  cover property (@(posedge clk) cover_hit[CovEmNeutral]);

  // Top-N lists, clears and backpressure
  c_topn_full :
  cover property (@(posedge clk) cover_hit[CovTopnFull]);
  c_topn_few :
  cover property (@(posedge clk) cover_hit[CovTopnFew]);
  c_topn_none :
  cover property (@(posedge clk) cover_hit[CovTopnNone]);
  c_topn_unlocked :
  cover property (@(posedge clk) cover_hit[CovTopnUnlocked]);
  c_topn_tie :
  cover property (@(posedge clk) cover_hit[CovTopnTie]);
  c_topn_tie_in_beat :
  cover property (@(posedge clk) cover_hit[CovTopnTieInBeat]);
  c_topn_tie_across_beats :
  cover property (@(posedge clk) cover_hit[CovTopnTieAcrossBeats]);
  c_topn_tie_at_last :
  cover property (@(posedge clk) cover_hit[CovTopnTieAtLast]);
  c_topn_saturated :
  cover property (@(posedge clk) cover_hit[CovTopnSaturated]);
  c_topn_empty :
  cover property (@(posedge clk) cover_hit[CovTopnEmpty]);
  c_topn_stands_main_empty :
  cover property (@(posedge clk) cover_hit[CovTopnStandsMainEmpty]);
  c_topn_clear_on_bus :
  cover property (@(posedge clk) cover_hit[CovTopnClearOnBus]);
  c_topn_release_at_clear :
  cover property (@(posedge clk) cover_hit[CovTopnReleaseAtClear]);
  c_topn_cut :
  cover property (@(posedge clk) cover_hit[CovTopnCut]);
  c_topn_drop :
  cover property (@(posedge clk) cover_hit[CovTopnDrop]);
  c_topn_stall_at_budget :
  cover property (@(posedge clk) cover_hit[CovTopnStallAtBudget]);
  c_topn_trailer_at_check :
  cover property (@(posedge clk) cover_hit[CovTopnTrailerAtCheck]);
  c_topn_stall_check_late :
  cover property (@(posedge clk) cover_hit[CovTopnStallCheckLate]);
  c_topn_both_stalled :
  cover property (@(posedge clk) cover_hit[CovTopnBothStalled]);
  c_topn_check_past_budget :
  cover property (@(posedge clk) cover_hit[CovTopnCheckPastBudget]);
  c_topn_token_lost :
  cover property (@(posedge clk) cover_hit[CovTopnTokenLost]);
  c_topn_token_spurious :
  cover property (@(posedge clk) cover_hit[CovTopnTokenSpurious]);

  // Jets
  c_jet_eight :
  cover property (@(posedge clk) jet_cover_hit[JetCovEight]);
  c_jet_more_seeds :
  cover property (@(posedge clk) jet_cover_hit[JetCovMoreSeeds]);
  c_jet_seed_tie :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeedTie]);
  c_jet_seed_tie_charged_first :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeedTieChargedFirst]);
  c_jet_seed_tie_upper_first :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeedTieUpperFirst]);
  c_jet_pt_tie :
  cover property (@(posedge clk) jet_cover_hit[JetCovPtTie]);
  c_jet_sort_reordered :
  cover property (@(posedge clk) jet_cover_hit[JetCovSortReordered]);
  c_jet_cone_inside :
  cover property (@(posedge clk) jet_cover_hit[JetCovConeInside]);
  c_jet_cone_outside :
  cover property (@(posedge clk) jet_cover_hit[JetCovConeOutside]);
  c_jet_cone_clamp :
  cover property (@(posedge clk) jet_cover_hit[JetCovConeClamp]);
  c_jet_seam :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeam]);
  c_jet_seed_threshold :
  cover property (@(posedge clk) jet_cover_hit[JetCovSeedThreshold]);
  c_jet_zero_pt_in_cone :
  cover property (@(posedge clk) jet_cover_hit[JetCovZeroPtInCone]);
  c_jet_neutral_member :
  cover property (@(posedge clk) jet_cover_hit[JetCovNeutralMember]);
  c_jet_muon_member :
  cover property (@(posedge clk) jet_cover_hit[JetCovMuonMember]);
  c_jet_pt_overflow :
  cover property (@(posedge clk) jet_cover_hit[JetCovPtOverflow]);
  c_jet_sat_member :
  cover property (@(posedge clk) jet_cover_hit[JetCovSatMember]);
  c_jet_settings_switch :
  cover property (@(posedge clk) jet_cover_hit[JetCovSettingsSwitch]);
  c_jet_range_refused :
  cover property (@(posedge clk) jet_cover_hit[JetCovRangeRefused]);
  c_jet_commit_at_readout :
  cover property (@(posedge clk) jet_cover_hit[JetCovCommitAtReadout]);
  c_jet_token_lost :
  cover property (@(posedge clk) jet_cover_hit[JetCovTokenLost]);
  c_jet_token_spurious :
  cover property (@(posedge clk) jet_cover_hit[JetCovTokenSpurious]);

  // HT jets
  c_ht_jet_pt_equal :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtPtEqual]);
  c_ht_jet_pt_below :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtPtBelow]);
  c_ht_jet_eta_equal :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtEtaEqual]);
  c_ht_jet_eta_above :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtEtaAbove]);
  c_ht_every_jet :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtEveryJet]);
  c_ht_no_jet :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtNoJet]);
  c_ht_settings_switch :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtSettingsSwitch]);
  c_ht_range_taken :
  cover property (@(posedge clk) jet_cover_hit[JetCovHtRangeTaken]);

  // Hadronic taus, from the model
  c_tau_one_prong :
  cover property (@(posedge clk) cover_hit[CovTauOneProng]);
  c_tau_one_prong_pi0 :
  cover property (@(posedge clk) cover_hit[CovTauOneProngPi0]);
  c_tau_three_prongs :
  cover property (@(posedge clk) cover_hit[CovTauThreeProngs]);
  c_tau_other_prongs :
  cover property (@(posedge clk) cover_hit[CovTauOtherProngs]);
  c_tau_isolated :
  cover property (@(posedge clk) cover_hit[CovTauIsolated]);
  c_tau_not_isolated :
  cover property (@(posedge clk) cover_hit[CovTauNotIsolated]);
  c_tau_iso_edge :
  cover property (@(posedge clk) cover_hit[CovTauIsoEdge]);
  c_tau_pi0_edge :
  cover property (@(posedge clk) cover_hit[CovTauPi0Edge]);
  c_tau_signal_edge :
  cover property (@(posedge clk) cover_hit[CovTauSignalEdge]);
  c_tau_shared :
  cover property (@(posedge clk) cover_hit[CovTauShared]);
  c_tau_both :
  cover property (@(posedge clk) cover_hit[CovTauBoth]);
  c_tau_saturated :
  cover property (@(posedge clk) cover_hit[CovTauSaturated]);
  c_tau_prongs_saturated :
  cover property (@(posedge clk) cover_hit[CovTauProngsSaturated]);
  c_tau_near_neutral_hadron :
  cover property (@(posedge clk) cover_hit[CovTauNearNeutralHadron]);
  c_tau_near_muon :
  cover property (@(posedge clk) cover_hit[CovTauNearMuon]);
  c_tau_near_off_vertex :
  cover property (@(posedge clk) cover_hit[CovTauNearOffVertex]);

  // Hadronic taus, from the testbench's own taus and checks
  c_tau_iso_equal :
  cover property (@(posedge clk) tau_cover_hit[TauCovIsoEqual]);
  c_tau_iso_rel_zero :
  cover property (@(posedge clk) tau_cover_hit[TauCovIsoRelZero]);
  c_tau_iso_rel_one :
  cover property (@(posedge clk) tau_cover_hit[TauCovIsoRelOne]);
  c_tau_iso_rel_max :
  cover property (@(posedge clk) tau_cover_hit[TauCovIsoRelMax]);
  c_tau_no_seed :
  cover property (@(posedge clk) tau_cover_hit[TauCovNoSeed]);
  c_tau_two_prongs :
  cover property (@(posedge clk) tau_cover_hit[TauCovTwoProngs]);
  c_tau_four_prongs :
  cover property (@(posedge clk) tau_cover_hit[TauCovFourProngs]);
  c_tau_pt_overflow :
  cover property (@(posedge clk) tau_cover_hit[TauCovPtOverflow]);
  c_tau_photon_overflow :
  cover property (@(posedge clk) tau_cover_hit[TauCovPhotonOverflow]);
  c_tau_sat_member :
  cover property (@(posedge clk) tau_cover_hit[TauCovSatMember]);
  c_tau_signal_inside :
  cover property (@(posedge clk) tau_cover_hit[TauCovSignalInside]);
  c_tau_signal_outside :
  cover property (@(posedge clk) tau_cover_hit[TauCovSignalOutside]);
  c_tau_signal_min :
  cover property (@(posedge clk) tau_cover_hit[TauCovSignalMin]);
  c_tau_signal_max :
  cover property (@(posedge clk) tau_cover_hit[TauCovSignalMax]);
  c_tau_pi0_equal :
  cover property (@(posedge clk) tau_cover_hit[TauCovPi0Equal]);
  c_tau_pi0_below :
  cover property (@(posedge clk) tau_cover_hit[TauCovPi0Below]);
  c_tau_seam :
  cover property (@(posedge clk) tau_cover_hit[TauCovSeam]);
  c_tau_settings_held :
  cover property (@(posedge clk) tau_cover_hit[TauCovSettingsHeld]);
  c_tau_jets_lost :
  cover property (@(posedge clk) tau_cover_hit[TauCovJetsLost]);

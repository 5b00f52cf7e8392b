// Model jets and sums

  // Jet with its calibrated and exact sums, its factor, the candidate slot of its seed and its
  // place in the order formed
  typedef struct {
    int pt;
    int px;
    int py;
    int raw_pt;
    int raw_px;
    int raw_py;
    int factor;
    int eta;
    int phi;
    int members;
    bit sat;
    int seed;
    int formed;
  } ym_mjet_t;

  // Calibration cases met by the jets of one event
  typedef struct packed {
    bit factor_zero;
    bit factor_one;
    bit factor_unity;
    bit factor_max;
    bit pt_bin_edge;
    bit pt_bin_clamp;
    bit eta_bin_edge;
    bit eta_bin_last;
    bit zero_pt_jet;
    bit zero_pt_tie;
    bit sort_reordered;
  } ym_jcal_cases_t;

  // Seed to candidate distance, each difference clamped to 511
  function automatic int jet_dr2(int eta_seed, int phi_seed, int eta, int phi);
    int deta, dphi;
    deta = abs_int(sext(longint'(eta - eta_seed), 13));
    dphi = abs_int(sext(longint'((phi - phi_seed) & 4095), 12));
    if (deta > int'(JetDeltaClamp)) deta = int'(JetDeltaClamp);
    if (dphi > int'(JetDeltaClamp)) dphi = int'(JetDeltaClamp);
    return deta * deta + dphi * dphi;
  endfunction

  // Candidate of slot 2k (lower half of beat k) or 2k + 1 (upper half), from record beats
  function automatic bit [127:0] cand_of_slot(ym_beat_t beats[$], int slot);
    return beats[1+slot/2][128*(slot%2)+:128];
  endfunction

  function automatic bit [127:0] cand_of_record(ym_beat_t beats[RecordBeats], int slot);
    return beats[1+slot/2][128*(slot%2)+:128];
  endfunction

  function automatic int cand_pt(ym_beat_t beats[RecordBeats], int slot);
    bit [127:0] cand = cand_of_record(beats, slot);
    return int'(cand[15:2]);
  endfunction

  // Top-N entry of one candidate slot
  function automatic bit [63:0] topn_entry(bit [127:0] cand, int slot);
    ym_topn_entry_t entry = '0;
    entry.pt = cand[15:2];
    entry.eta = cand[27:16];
    entry.phi = cand[39:28];
    entry.z0 = cand[49:40];
    entry.charge = cand[50];
    entry.ctype = ym_ctype_e'(cand[1:0]);
    entry.vertex = cand[116];
    entry.em = cand[117];
    entry.sat = cand[99];
    entry.slot = CandSlotW'(slot);
    return entry;
  endfunction

  // Seeded-cone jets of a record's candidate beats, uncalibrated, in the order formed
  function automatic void cluster_jets(input ym_beat_t beats[$], input int seed_pt,
                                       input int cone_dr2, ref ym_mjet_t jets[$]);
    int pt[NumCandSlots], eta[NumCandSlots], phi[NumCandSlots];
    int px[NumCandSlots], py[NumCandSlots];
    bit sat[NumCandSlots], claimed[NumCandSlots];
    ym_mjet_t jet;
    int seed;

    // Slot fields
    for (int slot = 0; slot < NumCandSlots; slot++) begin
      bit [127:0] cand = cand_of_slot(beats, slot);
      pt[slot] = int'(cand[15:2]);
      eta[slot] = sext(longint'(cand[27:16]), 12);
      phi[slot] = int'(cand[39:28]);
      px[slot] = sext(longint'(cand[74:59]), 16);
      py[slot] = sext(longint'(cand[90:75]), 16);
      sat[slot] = cand[99];
      claimed[slot] = 0;
    end

    // Form the jets hardest seed first
    jets.delete();
    for (int count = 0; count < NumJets; count++) begin
      seed = -1;
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        if (claimed[slot] || pt[slot] < seed_pt) continue;
        if (seed < 0 || pt[slot] > pt[seed]) seed = slot;
      end
      if (seed < 0) break;
      claimed[seed] = 1;
      jet = '{
          pt: 0,
          px: 0,
          py: 0,
          raw_pt: pt[seed],
          raw_px: px[seed],
          raw_py: py[seed],
          factor: JetCalOne,
          eta: eta[seed],
          phi: phi[seed],
          members: 1,
          sat: sat[seed],
          seed: seed,
          formed: count
      };
      for (int slot = 0; slot < NumCandSlots; slot++) begin
        if (claimed[slot] || pt[slot] == 0) continue;
        if (jet_dr2(eta[seed], phi[seed], eta[slot], phi[slot]) >= cone_dr2) continue;
        claimed[slot] = 1;
        jet.raw_pt += pt[slot];
        jet.raw_px += px[slot];
        jet.raw_py += py[slot];
        jet.members++;
        jet.sat |= sat[slot];
      end
      jet.pt = jet.raw_pt;
      jet.px = jet.raw_px;
      jet.py = jet.raw_py;
      jets.push_back(jet);
    end
  endfunction

  // Table entry of a jet: eta bin from the seed's |eta| (-2048 counts as 2048), pT bin from the
  // exact pT, both clamped to the last bin
  function automatic int jcal_factor(input bit [31:0] words[JetCalWords], input int eta,
                                     input int pt, input int shift, output int eta_bin,
                                     output int pt_bin);
    bit [31:0] word;
    eta_bin = abs_int(eta) >> JetCalEtaShift;
    if (eta_bin > int'(JetCalEtaBins) - 1) eta_bin = int'(JetCalEtaBins) - 1;
    pt_bin = pt >> shift;
    if (pt_bin > int'(JetCalPtBins) - 1) pt_bin = int'(JetCalPtBins) - 1;
    word = words[int'(JetCalPtBins) / 2 * eta_bin + pt_bin / 2];
    return pt_bin % 2 ? int'(word[JetCalOddLsb+:JetCalFactorW]) : int'(word[JetCalFactorW-1:0]);
  endfunction

  // Product with half a count added and the low ten bits dropped, arithmetic for px and py
  function automatic int jcal_apply(int value, int factor);
    longint product = longint'(value) * longint'(factor) + (longint'(1) <<< (JetCalFracW - 1));
    return int'(product >>> JetCalFracW);
  endfunction

  // Calibrate jets in the order formed. Off, every factor is 1024 and the table is not read.
  function automatic void calibrate_jets(ref ym_mjet_t jets[$], input bit enable, input int shift,
                                         input bit [31:0] words[JetCalWords],
                                         inout ym_jcal_cases_t cases);
    int eta_bin, pt_bin;
    foreach (jets[index]) begin
      jets[index].factor = int'(JetCalOne);
      if (enable) begin
        jets[index].factor = jcal_factor(words, jets[index].eta, jets[index].raw_pt, shift,
                                         eta_bin, pt_bin);
        cases.factor_zero |= jets[index].factor == 0;
        cases.factor_one |= jets[index].factor == 1;
        cases.factor_unity |= jets[index].factor == int'(JetCalOne);
        cases.factor_max |= jets[index].factor == JetCalFactorMax;
        cases.pt_bin_clamp |= (jets[index].raw_pt >> shift) > int'(JetCalPtBins) - 1;
        cases.pt_bin_edge |= pt_bin > 0 && jets[index].raw_pt == pt_bin << shift;
        cases.eta_bin_edge |= abs_int(jets[index].eta) % (1 << JetCalEtaShift) == 0 &&
            eta_bin > 0;
        cases.eta_bin_last |= eta_bin == int'(JetCalEtaBins) - 1;
      end
      jets[index].pt = jcal_apply(jets[index].raw_pt, jets[index].factor);
      jets[index].px = jcal_apply(jets[index].raw_px, jets[index].factor);
      jets[index].py = jcal_apply(jets[index].raw_py, jets[index].factor);
    end
  endfunction

  // Sort by calibrated pT, ties to the jet formed first, a jet of pT 0 included
  function automatic void sort_jets(ref ym_mjet_t jets[$], inout ym_jcal_cases_t cases);
    ym_mjet_t formed[$] = jets;
    int zero_count = 0;
    jets.delete();
    foreach (formed[index]) begin
      int position = jets.size();
      for (int other = 0; other < jets.size(); other++) begin
        if (formed[index].pt > jets[other].pt) begin
          position = other;
          break;
        end
      end
      jets.insert(position, formed[index]);
      if (formed[index].pt == 0) zero_count++;
    end
    cases.zero_pt_jet |= zero_count > 0;
    cases.zero_pt_tie |= zero_count > 1;

    // Note an order that differs from the one by exact pT
    for (int index = 1; index < jets.size(); index++) begin
      if (jets[index].raw_pt > jets[index-1].raw_pt ||
          (jets[index].raw_pt == jets[index-1].raw_pt &&
           jets[index].formed < jets[index-1].formed))
        cases.sort_reordered = 1;
    end
  endfunction

  // Jet as the record carries it, with the calibrated pT and the factor applied
  function automatic bit [JetW-1:0] pack_jet(ym_mjet_t jet);
    bit [JetW-1:0] value = '0;
    value[15:0]  = jet.pt > 65535 ? 16'hFFFF : 16'(jet.pt);
    value[27:16] = 12'(jet.eta);
    value[39:28] = 12'(jet.phi);
    value[46:40] = 7'(jet.members);
    value[47]    = jet.sat;
    value[48]    = jet.pt > 65535;
    value[60:49] = 12'(jet.factor);
    return value;
  endfunction

  // Jet beat 0 (jets 0 to 3) or 1 (jets 4 to 7), zero past the last jet
  function automatic ym_beat_t jet_beat(ym_mjet_t jets[$], int beat_index);
    ym_beat_t beat = '0;
    for (int entry = 0; entry < JetsPerBeat; entry++) begin
      int index = JetsPerBeat * beat_index + entry;
      if (index < jets.size()) beat[JetW*entry+:JetW] = pack_jet(jets[index]);
    end
    return beat;
  endfunction

  // HT jet: calibrated pT at least the threshold and seed |eta| at most the bound
  function automatic bit ht_jet(ym_mjet_t jet, int pt_min, int eta_max);
    return jet.pt >= pt_min && abs_int(jet.eta) <= eta_max;
  endfunction

  // HT sums of a record's jets, from their calibrated momenta
  function automatic ym_msums_t ht_sums(ym_mjet_t jets[$], int pt_min, int eta_max);
    ym_msums_t sums = '{px: 0, py: 0, sum: 0};
    foreach (jets[index]) begin
      if (!ht_jet(jets[index], pt_min, eta_max)) continue;
      sums.px += jets[index].px;
      sums.py += jets[index].py;
      sums.sum = sums.sum + jets[index].pt;
    end
    return sums;
  endfunction

  function automatic ym_sums_t sums_value(ym_msums_t sums);
    ym_sums_t value;
    value.px  = SumXyW'(sums.px);
    value.py  = SumXyW'(sums.py);
    value.sum = SumPtW'(sums.sum);
    return value;
  endfunction

  function automatic ym_msums_t sums_of(ym_sums_t value);
    ym_msums_t sums;
    sums.px  = longint'(value.px);
    sums.py  = longint'(value.py);
    sums.sum = longint'(value.sum);
    return sums;
  endfunction

  // Add a partial to one set, each sum saturating on its own
  function automatic ym_msums_t merge_sums(ym_msums_t own, ym_msums_t partial, inout bit saturated);
    ym_msums_t merged;
    merged.px  = clamp_signed(own.px + partial.px, SumXyW, saturated);
    merged.py  = clamp_signed(own.py + partial.py, SumXyW, saturated);
    merged.sum = own.sum + partial.sum;
    if (merged.sum > (longint'(1) <<< SumPtW) - 1) begin
      merged.sum = (longint'(1) <<< SumPtW) - 1;
      saturated  = 1;
    end
    return merged;
  endfunction

  // HT sums as the cascade and the sum tree carry them, never saturated
  function automatic ym_ht_sums_t ht_sums_value(ym_msums_t sums);
    ym_ht_sums_t value;
    value.px  = HtSumXyW'(sums.px);
    value.py  = HtSumXyW'(sums.py);
    value.sum = HtSumPtW'(sums.sum);
    return value;
  endfunction

  function automatic ym_msums_t ht_sums_of(ym_ht_sums_t value);
    ym_msums_t sums;
    sums.px  = longint'(value.px);
    sums.py  = longint'(value.py);
    sums.sum = longint'(value.sum);
    return sums;
  endfunction

  // Add an HT partial at the width of the sum tree, which does not saturate
  function automatic ym_msums_t merge_ht(ym_msums_t own, ym_msums_t partial);
    return ht_sums_of(ht_sums_value('{
                      px: own.px + partial.px, py: own.py + partial.py, sum: own.sum + partial.sum
                      }));
  endfunction

  // Merged HT fields of the event-sums beat, each saturating on its own
  function automatic bit [73:0] record_ht_fields(ym_msums_t merged, output bit saturated);
    longint sum = merged.sum;
    longint px, py;
    saturated = 0;
    px = clamp_signed(merged.px, SumXyW, saturated);
    py = clamp_signed(merged.py, SumXyW, saturated);
    if (sum > (longint'(1) <<< SumPtW) - 1) begin
      sum = (longint'(1) <<< SumPtW) - 1;
      saturated = 1;
    end
    return pack_sums(px, py, sum);
  endfunction

  // Jet output of the jet unit: jet[j] and exact[j] hold record jet j, calibrated, with the
  // local HT sums
  function automatic ym_jets_t jets_value(ym_mjet_t jets[$], longint slot,
                                          int ht_pt_min = HtJetPtDefault,
                                          int ht_eta_max = HtJetEtaDefault);
    ym_jets_t value = '0;
    value.valid = 1;
    value.slot  = 16'(slot);
    foreach (jets[index]) begin
      value.jet[index] = ym_jet_t'(pack_jet(jets[index]));
      value.exact[index].pt = JetCalPtW'(jets[index].pt);
      value.exact[index].px = JetCalXyW'(jets[index].px);
      value.exact[index].py = JetCalXyW'(jets[index].py);
    end
    value.ht = ht_sums_value(ht_sums(jets, ht_pt_min, ht_eta_max));
    return value;
  endfunction

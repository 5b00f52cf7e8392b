// Record packer unit test

module tb_ym_out_pack;
  import ym_pkg::*;

  localparam int unsigned CrcW = 32;
  localparam int unsigned Deadline = 124;
  localparam int unsigned MetEarliest = 276;
  localparam int unsigned MetLatest = 332;
  localparam int unsigned MaxCycles = 100000;
  localparam int unsigned GapCycles = 20;
  localparam logic [CrcW-1:0] CrcPoly = 32'hEDB8_8320;
  localparam int unsigned SumsLostBit = 181;
  localparam int unsigned ChainVtxBit = 182;
  localparam int unsigned FormatBeats = 57;
  localparam int unsigned FormatJetBeat = 51;
  localparam int unsigned FormatEventSumsBeat = 53;
  localparam int unsigned FormatIsoBeat = 54;
  localparam int unsigned FormatTauBeat = 55;
  localparam int unsigned IsoEntryW = 32;
  localparam int unsigned IsoFieldsW = 26;
  localparam int unsigned FormatTaus = 2;
  localparam int unsigned TauEntryW = 128;
  localparam int unsigned TauFieldsW = 88;
  localparam logic [7:0] FormatVersion = 8'h17;
  localparam int unsigned StorageSlots = 4;
  localparam int unsigned StallPhase = 20;
  localparam int unsigned HtSaturatedBit = 103;
  localparam longint FieldXyMax = (longint'(1) << (SumXyW - 1)) - 1;
  localparam longint FieldXyMin = -(longint'(1) << (SumXyW - 1));
  localparam longint FieldPtMax = (longint'(1) << SumPtW) - 1;
  localparam longint HtReach = 8 * 6289544;

  // Merged HT sums of a record: drawn from each field's cases, exactly at the
  // field's edges, one past them, or at the largest sums of a chain of eight
  typedef enum int unsigned {
    HtRandom,
    HtAtEdge,
    HtPastEdge,
    HtReachable
  } ht_case_e;

  // Merged HT sums forced for a slot
  ht_case_e ht_case[int];

  typedef logic [RecordW-1:0] beat_t;

  // One event as the pipeline delivers it, with its expected beats
  class Record;
    int        slot;
    bit        present;
    bit        beats_only;
    bit        met_removed;
    bit        lost;
    bit        sums_lost;
    ym_token_t token;
    ym_met_t   met;
    int        met_offset;
    int        met_cycle;
    beat_t     header;
    beat_t     cand         [CandBeats];
    beat_t     sums;
    beat_t     status;
    beat_t     event_sums;
    ym_jets_t  jets;
    bit        jets_removed;
    bit        jets_taken;
    beat_t     jet_beat     [ JetBeats];
    beat_t     iso_beat;
    beat_t     tau_beat;
  endclass

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          pipe_clear;
  ym_sched_t     sched;
  ym_static_t    static_cfg;
  ym_cand_beat_t beat;
  logic          token_valid;
  ym_token_t     token;
  ym_met_t       met;
  ym_jets_t      jets;
  logic          jet_due;
  logic          sync_error;
  beat_t         tdata;
  logic          tvalid;
  logic          tready;
  logic          tlast;
  logic          busy;
  logic          record_cut;
  logic          record_drop;
  logic          release_full;

  ym_out_pack u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .pipe_clear_i  (pipe_clear),
      .sched_i       (sched),
      .static_i      (static_cfg),
      .beat_i        (beat),
      .token_valid_i (token_valid),
      .token_i       (token),
      .met_i         (met),
      .met_due_i     (met.valid),
      .jets_i        (jets),
      .jet_due_i     (jet_due),
      .sync_error_i  (sync_error),
      .tdata_o       (tdata),
      .tvalid_o      (tvalid),
      .tready_i      (tready),
      .tlast_o       (tlast),
      .busy_o        (busy),
      .record_cut_o  (record_cut),
      .record_drop_o (record_drop),
      .release_full_o(release_full)
  );

  // Check the stream accounting that the packer proof shows
  ym_stream_check #(
      .NumBeats  (RecordBeats),
      .MaxWaiting(NumRecordSlots)
  ) u_stream_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .release_i(sched.emit),
      .drop_i   (record_drop),
      .tvalid_i (tvalid),
      .tready_i (tready),
      .tlast_i  (tlast)
  );

  always #5 clk = !clk;

  // Phase settings
  string        phase_name;
  int           latency;
  int           num_active;
  int           missing               [$];
  int           stall_permille;
  int           sync_permille;
  int           stall_start;
  int           stall_length;
  int           stall_slot;
  int           start_cycle;
  int           slot_base = 0;
  int           beats_only            [$];
  int           no_met                [$];
  int           no_jets               [$];
  int           spurious_permille = 0;
  int           stall_per_slot = 0;
  int           met_at                [int];
  int           clear_slot = -1;
  int           clear_offset;
  bit           flush_lost = 1'b1;
  int           clear_cycle = -1;
  int           chain_flagged         [$];
  int           tau_full              [$];
  int           sync_slots            [$];
  int           sync_offsets          [$];
  int           sync_expected         [$];
  int           sync_cycles           [$];

  // Merged HT sums forced for a slot

  // Reference model state
  Record        recs                  [int];
  int           waiting               [$];
  int           release_cycle         [int];
  int           cur;
  int           cur_beat;
  bit           cur_cut;
  bit           cur_empty;
  bit           cur_prev_cut;
  beat_t        cur_header;
  beat_t        cur_trailer;
  logic  [31:0] crc;
  bit           sync_flag;
  int           dropped;
  bit           prev_cut;
  bit           start_now;
  bit           start_present;

  // Results
  int           cycle = 0;
  int           errors = 0;
  int           whole;
  int           cut_records;
  int           drop_records;
  int           empties;
  int           starts_at_emit;
  int           dropped_reported;
  int           prev_cut_reported;
  int           late_sums;
  int           sums_lost_sent;
  int           full_releases;
  int           jet_records;
  int           jets_missing_sent;
  int           cuts_on_jets;
  int           cuts_on_event_sums;
  int           event_sums_sent;
  int           track_saturated_sent;
  int           spurious_jets;
  int           iso_filled_sent;
  int           iso_zero_sent;
  int           iso_unlocked_sent;
  int           iso_without_jets;
  int           cuts_on_iso;
  int           tau_filled_sent;
  int           tau_both_sent;
  int           tau_zero_sent;
  int           tau_unlocked_sent;
  int           tau_without_jets;
  int           tau_stale_hidden;
  int           cuts_on_tau;
  int           chain_flags_sent;
  int           chain_flags_lost;
  int           ht_saturated_sent;
  int           ht_edge_sent;
  int           started_at            [int];
  bit           sync_sent             [int];

  localparam string BenchName = "tb_ym_out_pack";

  `include "dv/units/ym_crc_reference.svh"
  `include "dv/units/ym_unit_seed.svh"

  function automatic logic [31:0] random32();
    return $urandom();
  endfunction

  // Draw the track fields from their own xorshift generator, so they leave
  // the stimulus of every other field as it was
  logic [31:0] track_state = 32'h1357_9BDF;

  function automatic logic [31:0] track_random32();
    track_state ^= track_state << 13;
    track_state ^= track_state >> 17;
    track_state ^= track_state << 5;
    return track_state;
  endfunction

  // Draw the isolation entries and the chain vertex flag from generators of
  // their own as well
  logic [31:0] iso_state = 32'h2468_ACE1;
  logic [31:0] chain_state = 32'h0F1E_2D3C;
  logic [31:0] tau_state = 32'h3C5A_96E1;

  function automatic logic [31:0] iso_random32();
    iso_state ^= iso_state << 13;
    iso_state ^= iso_state >> 17;
    iso_state ^= iso_state << 5;
    return iso_state;
  endfunction

  function automatic logic [31:0] tau_random32();
    tau_state ^= tau_state << 13;
    tau_state ^= tau_state >> 17;
    tau_state ^= tau_state << 5;
    return tau_state;
  endfunction

  logic [31:0] ht_state = 32'h5A0F_C3E7;
  logic [31:0] jet_state = 32'h7E31_05B9;

  function automatic logic [31:0] ht_random32();
    ht_state ^= ht_state << 13;
    ht_state ^= ht_state >> 17;
    ht_state ^= ht_state << 5;
    return ht_state;
  endfunction

  function automatic logic [31:0] jet_random32();
    jet_state ^= jet_state << 13;
    jet_state ^= jet_state >> 17;
    jet_state ^= jet_state << 5;
    return jet_state;
  endfunction

  function automatic logic [31:0] chain_random32();
    chain_state ^= chain_state << 13;
    chain_state ^= chain_state >> 17;
    chain_state ^= chain_state << 5;
    return chain_state;
  endfunction

  // Random isolation entries of a locked event, some without a seed. The
  // reserved bits are random too, and the beat must carry them as zero.
  function automatic logic [NumIso-1:0][IsoEntryW-1:0] make_iso();
    logic [NumIso-1:0][IsoEntryW-1:0] value;
    for (int i = 0; i < NumIso; i++) begin
      logic [31:0] draw = iso_random32();
      value[i] = iso_random32();
      if (draw[1:0] == 2'd0) begin
        value[i][IsoFieldsW-1:0] = '0;
      end else begin
        value[i][25:24] = (i < IsoFirstG) ? 2'd1 : (i < IsoFirstTau) ? 2'd2 : 2'd3;
      end
    end
    return value;
  endfunction

  // Isolation beat from the entries, reserved bits cleared
  function automatic beat_t iso_expected(input logic [NumIso-1:0][IsoEntryW-1:0] entries);
    beat_t value = '0;
    for (int i = 0; i < NumIso; i++) value[IsoEntryW*i+:IsoFieldsW] = entries[i][IsoFieldsW-1:0];
    return value;
  endfunction

  // Random taus of a locked event, some without a seed, with random reserved
  // bits. With both set, neither tau is missing.
  function automatic logic [FormatTaus-1:0][TauEntryW-1:0] make_taus(input bit both);
    logic [FormatTaus-1:0][TauEntryW-1:0] value;
    for (int t = 0; t < FormatTaus; t++) begin
      logic [31:0] draw = tau_random32();
      for (int w = 0; w < TauEntryW / 32; w++) value[t][32*w+:32] = tau_random32();
      if (!both && draw[1:0] == 2'd0) value[t][TauFieldsW-1:0] = '0;
      else if (value[t][TauFieldsW-1:0] == '0) value[t][0] = 1'b1;
    end
    return value;
  endfunction

  // Tau beat from the taus, reserved bits cleared
  function automatic beat_t tau_expected(input logic [FormatTaus-1:0][TauEntryW-1:0] taus);
    beat_t value = '0;
    for (int t = 0; t < FormatTaus; t++) value[TauEntryW*t+:TauFieldsW] = taus[t][TauFieldsW-1:0];
    return value;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int w = 0; w < RecordW / 32; w++) value[32*w+:32] = random32();
    return value;
  endfunction

  // Random jets of one event: up to eight filled entries, then zero entries
  function automatic ym_jets_t make_jets(input int slot);
    ym_jets_t value = '0;
    int count = $urandom_range(NumJets);
    value.valid = 1'b1;
    value.slot  = 16'(slot_base + slot);
    for (int j = 0; j < NumJets; j++) begin
      value.exact[j].pt = JetCalPtW'(random32());
      value.exact[j].px = JetCalXyW'(random32());
      value.exact[j].py = JetCalXyW'(random32());
      if (j < count) begin
        value.jet[j].pt       = 16'(random32());
        value.jet[j].eta      = 12'(random32());
        value.jet[j].phi      = 12'(random32());
        value.jet[j].members  = 7'($urandom_range(NumCandSlots, 1));
        value.jet[j].sat      = 1'($urandom_range(1));
        value.jet[j].pt_ovf   = 1'($urandom_range(1));
        value.jet[j].factor   = JetCalFactorW'(jet_random32());
        value.jet[j].reserved = 3'(jet_random32());
      end
    end
    return value;
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // One merged HT component of a field whose range is low to high, at the
  // component's full width. A random component lies in the field's range
  // half of the time.
  function automatic longint ht_component(input ht_case_e kind, input longint low,
                                          input longint high, input longint full_low,
                                          input longint full_high);
    logic [31:0] draw = ht_random32();
    logic [63:0] bits = {ht_random32(), ht_random32()};
    bit upper = draw[8];
    ht_case_e pick = kind;
    if (kind == HtRandom) begin
      unique case (draw[2:0])
        3'd4: pick = HtAtEdge;
        3'd5: pick = HtPastEdge;
        3'd6: return full_low + longint'(bits % 64'(full_high - full_low + 1));
        3'd7: pick = HtReachable;
        default: return low + longint'(bits % 64'(high - low + 1));
      endcase
    end
    unique case (pick)
      HtAtEdge: return upper ? high : low;
      HtPastEdge: return upper ? high + 1 : low - 1;
      default: return (upper || low == 0) ? HtReach : -HtReach;
    endcase
  endfunction

  function automatic ym_ht_sums_t make_merged_ht(input ht_case_e kind);
    ym_ht_sums_t value;
    longint xy_full_max = (longint'(1) << (HtSumXyW - 1)) - 1;
    value.px = HtSumXyW'(ht_component(kind, FieldXyMin, FieldXyMax, -xy_full_max - 1, xy_full_max));
    value.py = HtSumXyW'(ht_component(kind, FieldXyMin, FieldXyMax, -xy_full_max - 1, xy_full_max));
    value.sum = HtSumPtW'(ht_component(kind, 0, FieldPtMax, 0, (longint'(1) << HtSumPtW) - 1));
    return value;
  endfunction

  // Build one event and its expected beats from the record format
  function automatic Record make_record(input int slot, input bit present, input bit beats_only);
    Record r = new();
    r.slot       = slot;
    r.present    = present;
    r.beats_only = beats_only;
    r.token      = '0;
    r.met_cycle  = -1;
    r.met        = '0;
    r.header     = '0;
    r.sums       = '0;
    r.status     = '0;
    r.event_sums = '0;
    r.jets       = '0;
    r.iso_beat   = '0;
    r.tau_beat   = '0;
    foreach (r.jet_beat[b]) r.jet_beat[b] = '0;
    if (!present && !beats_only) return r;

    r.token.event_num   = 16'(random32());
    r.token.slot        = 16'(slot_base + slot);
    r.token.locked      = ($urandom_range(9) != 0);
    r.token.bank        = 1'($urandom_range(1));
    r.token.late_commit = ($urandom_range(7) == 0);
    r.token.vtx_missing = ($urandom_range(3) == 0);
    r.token.vtx_z0      = 10'(random32());
    for (int l = 0; l < NumLinks; l++) r.token.link[l] = random32();
    foreach (tau_full[i]) if (tau_full[i] == slot) r.token.locked = 1'b1;

    r.met.valid = 1'b1;
    r.met.slot = 16'(slot_base + slot);
    r.met.local_sums.px = 25'(random32());
    r.met.local_sums.py = 25'(random32());
    r.met.local_sums.sum = 24'(random32());
    r.met.merged.px = 25'(random32());
    r.met.merged.py = 25'(random32());
    r.met.merged.sum = 24'(random32());
    r.met.merged_partial = 1'($urandom_range(1));
    r.met.incomplete = 1'($urandom_range(1));
    r.met.saturated = 1'($urandom_range(1));
    r.met.head = 1'($urandom_range(1));
    r.met.met.mag = 16'(random32());
    r.met.met.angle = 12'(random32());
    r.met.met.mag_ovf = 1'($urandom_range(1));
    r.met.local_ht.px = HtSumXyW'($signed(ht_random32()) >>> 9);
    r.met.local_ht.py = HtSumXyW'($signed(ht_random32()) >>> 9);
    r.met.local_ht.sum = HtSumPtW'(ht_random32() >> 9);
    r.met.merged_ht = make_merged_ht(ht_case.exists(slot) ? ht_case[slot] : HtRandom);
    r.met.mht.mag = 16'(random32());
    r.met.mht.angle = 12'(random32());
    r.met.mht.mag_ovf = 1'($urandom_range(1));
    r.met.local_trk.px = 25'(track_random32());
    r.met.local_trk.py = 25'(track_random32());
    r.met.local_trk.sum = 24'(track_random32());
    r.met.merged_trk.px = 25'(track_random32());
    r.met.merged_trk.py = 25'(track_random32());
    r.met.merged_trk.sum = 24'(track_random32());
    r.met.trk_saturated = track_random32() >= 32'h8000_0000;
    r.met.trkmet.mag = 16'(track_random32());
    r.met.trkmet.angle = 12'(track_random32());
    r.met.trkmet.mag_ovf = track_random32() >= 32'h8000_0000;
    r.met.vtx_missing = chain_random32() >= 32'h8000_0000;
    foreach (chain_flagged[i]) if (chain_flagged[i] == slot) r.met.vtx_missing = 1'b1;
    case ($urandom_range(
        3
    ))
      0: r.met_offset = MetLatest;
      1: r.met_offset = MetEarliest;
      default: r.met_offset = $urandom_range(MetLatest, MetEarliest);
    endcase

    r.header[15:0] = r.token.locked ? r.token.event_num : 16'd0;
    r.header[32] = r.token.locked;
    r.header[34] = r.token.bank;
    r.header[35] = r.token.late_commit;
    r.header[36] = r.token.vtx_missing;
    r.header[73:64] = r.token.vtx_z0;

    for (int k = 0; k < CandBeats; k++) r.cand[k] = random_beat();

    r.sums[23:0] = r.met.local_sums.sum;
    r.sums[48:24] = r.met.local_sums.py;
    r.sums[73:49] = r.met.local_sums.px;
    r.sums[97:74] = r.met.merged.sum;
    r.sums[122:98] = r.met.merged.py;
    r.sums[147:123] = r.met.merged.px;
    r.sums[163:148] = r.met.met.mag;
    r.sums[175:164] = r.met.met.angle;
    r.sums[176] = r.met.met.mag_ovf;
    r.sums[177] = r.met.saturated;
    r.sums[178] = r.met.merged_partial;
    r.sums[179] = r.met.incomplete;
    r.sums[180] = r.met.head;
    r.sums[ChainVtxBit] = r.met.vtx_missing;

    r.event_sums[23:0] = SumPtW'(clamp(r.met.merged_ht.sum, 0, FieldPtMax));
    r.event_sums[48:24] = SumXyW'(clamp(r.met.merged_ht.py, FieldXyMin, FieldXyMax));
    r.event_sums[73:49] = SumXyW'(clamp(r.met.merged_ht.px, FieldXyMin, FieldXyMax));
    r.event_sums[89:74] = r.met.mht.mag;
    r.event_sums[101:90] = r.met.mht.angle;
    r.event_sums[102] = r.met.mht.mag_ovf;
    r.event_sums[103] = r.met.merged_ht.sum > FieldPtMax ||
        r.met.merged_ht.px != clamp(r.met.merged_ht.px, FieldXyMin, FieldXyMax) ||
        r.met.merged_ht.py != clamp(r.met.merged_ht.py, FieldXyMin, FieldXyMax);
    r.event_sums[127:104] = SumPtW'(r.met.local_ht.sum);
    r.event_sums[151:128] = r.met.merged_trk.sum;
    r.event_sums[176:152] = r.met.merged_trk.py;
    r.event_sums[201:177] = r.met.merged_trk.px;
    r.event_sums[217:202] = r.met.trkmet.mag;
    r.event_sums[229:218] = r.met.trkmet.angle;
    r.event_sums[230] = r.met.trkmet.mag_ovf;
    r.event_sums[231] = r.met.trk_saturated;
    r.event_sums[255:232] = r.met.local_trk.sum;

    for (int l = 0; l < NumLinks; l++) begin
      r.status[32*l+:8]     = r.token.link[l].fault;
      r.status[32*l+8+:12]  = r.token.link[l].received;
      r.status[32*l+20+:12] = r.token.link[l].dropped;
    end
    r.status[192] = r.token.vtx_missing;

    r.jets = make_jets(slot);
    for (int j = 0; j < NumJets; j++) begin
      ym_jet_t word = r.jets.jet[j];
      word.reserved = '0;
      r.jet_beat[j/JetsPerBeat][JetW*(j%JetsPerBeat)+:JetW] = word;
    end

    // The jet unit sends no isolation entries and no taus for an unlocked event
    if (r.token.locked) begin
      bit both = 1'b0;
      foreach (tau_full[i]) if (tau_full[i] == slot) both = 1'b1;
      r.jets.iso = make_iso();
      r.jets.tau = make_taus(both);
    end
    r.iso_beat = iso_expected(r.jets.iso);
    r.tau_beat = tau_expected(r.jets.tau);
    return r;
  endfunction

  // Cycles of an event at the packer
  function automatic int token_cycle(input int slot);
    return start_cycle + SlotCycles * slot + latency - PipeDepth + OffCandOut;
  endfunction

  function automatic int emit_cycle(input int slot);
    return start_cycle + SlotCycles * slot + latency;
  endfunction

  function automatic int met_cycle_of(input int slot);
    return start_cycle + SlotCycles * slot + latency - PipeDepth + recs[slot].met_offset;
  endfunction

  // Start of a record with no stall but the one of the phase. A record that
  // starts when the trailer before it is accepted offers its header in the
  // next cycle, one cycle later than on an idle bus.
  function automatic int planned_start(input int slot);
    int start = emit_cycle(0);
    bit behind = 1'b0;
    for (int s = 1; s <= slot; s++) begin
      int trailer_taken = start + FormatBeats - 1 + int'(behind) +
          ((s - 1 == stall_slot) ? stall_length : 0);
      behind = trailer_taken >= emit_cycle(s);
      start  = behind ? trailer_taken : emit_cycle(s);
    end
    return start;
  endfunction

  // An event whose token came at or before the clear and whose release comes
  // after it is lost. A record released at or before the clear whose sums had
  // not arrived by the clear cycle loses its sums.
  task automatic apply_clear();
    foreach (recs[s]) begin
      bit sums_missing;
      if (!recs[s].present) continue;
      sums_missing = recs[s].met_removed ||
          (clear_cycle >= 0 && met_cycle_of(s) > clear_cycle && token_cycle(s) <= clear_cycle);
      recs[s].lost = clear_cycle >= 0 && token_cycle(s) <= clear_cycle &&
          emit_cycle(s) > clear_cycle;
      recs[s].sums_lost = !recs[s].lost && sums_missing;
    end
  endtask

  // After the clear the units upstream send nothing more of the events it lost
  function automatic bit flushed(input int slot, input int now);
    return flush_lost && clear_cycle >= 0 && now > clear_cycle && token_cycle(slot) <= clear_cycle;
  endfunction

  // The control unit predicts no jets for a read-out that a clear lost
  function automatic bit jets_predicted(input int readout_cycle);
    return !(clear_cycle >= 0 && readout_cycle <= clear_cycle - 2 &&
             readout_cycle + OffJets > clear_cycle);
  endfunction

  // Index within the phase of a slot count on the bus
  function automatic int slot_index(input logic [SlotW-1:0] slot);
    logic [SlotW-1:0] index;
    index = slot - 16'(slot_base);
    return int'(index);
  endfunction

  // A later active slot of the same storage slot has started
  function automatic bit needed(input int slot, input int now);
    for (int later = slot + StorageSlots; later < num_active; later += StorageSlots) begin
      if (start_cycle + SlotCycles * later < now) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit overdue(input int slot, input int now);
    return (now - release_cycle[slot] >= Deadline) && needed(slot, now);
  endfunction

  function automatic beat_t trailer(input logic [CrcW-1:0] state, input bit truncated,
                                    input int beats);
    beat_t value = '0;
    value[31:0]  = state ^ '1;
    value[32]    = truncated;
    value[38:33] = 6'(beats);
    return value;
  endfunction

  function automatic beat_t expected_beat();
    case (cur_beat)
      BeatHeader: return cur_header;
      BeatSums:
      return cur_empty ? '0 : recs[cur].sums_lost ? beat_t'(1) << SumsLostBit : recs[cur].sums;
      BeatStatus: return (cur_empty ? '0 : recs[cur].status) | (beat_t'(cur_prev_cut) << 193);
      BeatJets, BeatJets + 1:
      return (cur_empty || !recs[cur].jets_taken) ? '0 : recs[cur].jet_beat[cur_beat-BeatJets];
      FormatEventSumsBeat: return (cur_empty || recs[cur].sums_lost) ? '0 : recs[cur].event_sums;
      FormatIsoBeat: return (cur_empty || !recs[cur].jets_taken) ? '0 : recs[cur].iso_beat;
      FormatTauBeat: return (cur_empty || !recs[cur].jets_taken) ? '0 : recs[cur].tau_beat;
      BeatTrailer: return cur_trailer;
      default: return cur_empty ? '0 : recs[cur].cand[cur_beat-1];
    endcase
  endfunction

  // Start the oldest waiting record unless it is due to be dropped
  task automatic try_start(input int now);
    int slot;
    if (waiting.size() == 0) return;
    slot = waiting[0];
    if (overdue(slot, now)) return;
    void'(waiting.pop_front());
    cur               = slot;
    cur_beat          = 0;
    cur_cut           = 1'b0;
    cur_empty         = !recs[slot].present || recs[slot].lost;
    cur_prev_cut      = prev_cut;
    crc               = '1;
    cur_header        = '0;
    cur_header[31:16] = 16'(slot_base + slot);
    cur_header[47:40] = 8'(dropped);
    cur_header[50:48] = static_cfg.chain_pos;
    cur_header[63:56] = FormatVersion;
    if (cur_empty) begin
      cur_header[33] = 1'b1;
      empties++;
    end else begin
      cur_header     = cur_header | recs[slot].header;
      cur_header[37] = sync_flag || sync_error;
    end
    if (dropped != 0) dropped_reported++;
    if (prev_cut) prev_cut_reported++;
    if (now == release_cycle[slot]) starts_at_emit++;
    started_at[slot] = now;
    start_now        = 1'b1;
    start_present    = !cur_empty;
  endtask

  // A merged HT component exactly at the edge of its field
  function automatic bit ht_at_edge(input ym_ht_sums_t value);
    return value.sum == FieldPtMax || value.px == FieldXyMax || value.px == FieldXyMin ||
        value.py == FieldXyMax || value.py == FieldXyMin;
  endfunction

  // One cycle of the reference model, checked against the block
  task automatic model_step(input int now);
    bit    cut_event = 1'b0;
    bit    drop_event = 1'b0;
    bit    exp_valid;
    bit    exp_last;
    bit    exp_full;
    beat_t exp_data;

    start_now     = 1'b0;
    start_present = 1'b0;
    exp_full      = 1'b0;
    if (sched.emit) begin
      int slot = slot_index(sched.emit_slot);
      waiting.push_back(slot);
      release_cycle[slot] = now;
      exp_full = recs[slot].present && !recs[slot].lost;
      full_releases += exp_full;
    end
    if (release_full !== exp_full) begin
      errors++;
      $error("%s cycle %0d: release_full %b, expected %b", phase_name, now, release_full, exp_full);
    end

    if (cur >= 0 && !cur_cut && cur_beat != BeatTrailer && overdue(cur, now)) begin
      cur_cut   = 1'b1;
      cut_event = 1'b1;
    end
    foreach (waiting[i]) begin
      if (overdue(waiting[i], now)) begin
        waiting.delete(i);
        drop_event = 1'b1;
        drop_records++;
        break;
      end
    end

    if (cur < 0) try_start(now);

    exp_valid = (cur >= 0);
    exp_last  = exp_valid && (cur_beat == BeatTrailer);
    exp_data  = exp_valid ? expected_beat() : '0;
    if (tvalid !== exp_valid || (exp_valid && (tdata !== exp_data || tlast !== exp_last))) begin
      errors++;
      $error("%s cycle %0d: valid %b last %b data %h, expected %b %b %h for slot %0d beat %0d",
             phase_name, now, tvalid, tlast, tdata, exp_valid, exp_last, exp_data, cur, cur_beat);
    end
    if (exp_valid && cur_beat == BeatHeader && !cur_empty) sync_sent[cur] = tdata[37];
    if (record_cut !== cut_event || record_drop !== drop_event) begin
      errors++;
      $error("%s cycle %0d: cut %b drop %b, expected %b %b", phase_name, now, record_cut,
             record_drop, cut_event, drop_event);
    end

    if (exp_valid && tready) begin
      if (cur_beat == BeatTrailer) begin
        if (cur_cut) cut_records++;
        else whole++;
        cur = -1;
        try_start(now);
      end else begin
        if (cur_beat == BeatSums && !cur_empty && recs[cur].sums_lost) sums_lost_sent++;
        if (cur_beat == FormatEventSumsBeat && !cur_empty && !recs[cur].sums_lost) begin
          event_sums_sent++;
          track_saturated_sent += recs[cur].met.trk_saturated;
          if (exp_data[HtSaturatedBit]) ht_saturated_sent++;
          else if (ht_at_edge(recs[cur].met.merged_ht)) ht_edge_sent++;
        end
        if (cur_beat == BeatJets && !cur_empty) begin
          if (recs[cur].jets_taken) jet_records++;
          else jets_missing_sent++;
        end
        if (cur_beat == FormatIsoBeat && !cur_empty) begin
          if (exp_data != '0) iso_filled_sent++;
          else iso_zero_sent++;
          if (!recs[cur].token.locked) iso_unlocked_sent++;
          if (!recs[cur].jets_taken) iso_without_jets++;
        end
        if (cur_beat == FormatTauBeat && !cur_empty) begin
          int earlier = cur - StorageSlots;
          if (exp_data != '0) tau_filled_sent++;
          else tau_zero_sent++;
          if (exp_data[TauFieldsW-1:0] != '0 && exp_data[TauEntryW+:TauFieldsW] != '0) begin
            tau_both_sent++;
          end
          if (!recs[cur].token.locked) tau_unlocked_sent++;
          if (!recs[cur].jets_taken) begin
            tau_without_jets++;
            if (earlier >= 0 && recs[earlier].jets_taken && recs[earlier].tau_beat != '0) begin
              tau_stale_hidden++;
            end
          end
        end
        if (cur_beat == BeatSums && !cur_empty && recs[cur].met.vtx_missing) begin
          if (exp_data[ChainVtxBit]) chain_flags_sent++;
          else chain_flags_lost++;
        end
        if (cur_beat == BeatSums && !cur_empty && recs.exists(
                cur + 1
            ) && recs[cur+1].present && recs[cur+1].met_cycle >= 0 &&
                recs[cur+1].met_cycle < now) begin
          late_sums++;
        end
        crc = crc_step(crc, exp_data);
        if (cur_cut) begin
          if (cur_beat == BeatJets || cur_beat == BeatJets + 1) cuts_on_jets++;
          if (cur_beat == FormatEventSumsBeat) cuts_on_event_sums++;
          if (cur_beat == FormatIsoBeat) cuts_on_iso++;
          if (cur_beat == FormatTauBeat) cuts_on_tau++;
          cur_trailer = trailer(crc, 1'b1, cur_beat + 1);
          cur_beat    = BeatTrailer;
        end else if (cur_beat == BeatTrailer - 1) begin
          cur_trailer = trailer(crc, 1'b0, BeatTrailer);
          cur_beat    = BeatTrailer;
        end else begin
          if (cur_beat == CandBeats && !cur_empty && recs[cur].met_cycle < 0) begin
            recs[cur].sums_lost = 1'b1;
          end
          cur_beat++;
        end
      end
    end

    // A sync report in the start cycle went into the record that starts. It
    // stands for a pulse in the cycle before, because the timer registers it.
    if (start_now && start_present) sync_flag = 1'b0;
    else if (sync_error) sync_flag = 1'b1;
    if (start_now) dropped = drop_event;
    else if (drop_event && dropped < 255) dropped++;
    if (start_now) prev_cut = 1'b0;
    else if (cut_event) prev_cut = 1'b1;
  endtask

  // Drive the schedule and the pipeline outputs for one cycle
  task automatic drive(input int now, input bit running);
    int rel = now - start_cycle;
    int readout_offset = latency - PipeDepth;
    sched       = '0;
    beat        = '0;
    token_valid = 1'b0;
    token       = '0;
    met         = '0;
    jets        = '0;
    jet_due     = 1'b0;
    pipe_clear  = running && (now == clear_cycle);
    sync_error  = running && ($urandom_range(999) < sync_permille);
    foreach (sync_cycles[i]) if (running && now == sync_cycles[i]) sync_error = 1'b1;
    tready = ($urandom_range(999) >= stall_permille);
    if (now >= stall_start && now < stall_start + stall_length) tready = 1'b0;
    if (rel >= 0 && rel % SlotCycles >= StallPhase &&
        rel % SlotCycles < StallPhase + stall_per_slot) begin
      tready = 1'b0;
    end
    if (!running || rel < 0) return;

    sched.running    = 1'b1;
    sched.phase      = 6'(rel % SlotCycles);
    sched.slot       = 16'(slot_base + rel / SlotCycles);
    sched.slot_start = (sched.phase == 0);
    sched.accept     = (rel / SlotCycles) < num_active;

    for (int s = 0; s < num_active; s++) begin
      int readout = SlotCycles * s + readout_offset;
      int k = rel - (readout + OffCandOut);
      if (rel == readout) begin
        sched.readout      = 1'b1;
        sched.readout_slot = 16'(slot_base + s);
      end
      if (rel == SlotCycles * s + latency) begin
        sched.emit      = 1'b1;
        sched.emit_slot = 16'(slot_base + s);
      end
      if (rel == readout + OffJets) begin
        jet_due = jets_predicted(start_cycle + readout);
        if (recs[s].jets_removed) begin
          jets       = make_jets(s);
          jets.iso   = make_iso();
          jets.tau   = make_taus(1'b1);
          jets.valid = 1'b0;
        end else if ((recs[s].present || recs[s].beats_only) && !flushed(s, now)) begin
          jets = recs[s].jets;
          recs[s].jets_taken = jet_due;
        end
      end
      if (!recs[s].present && !recs[s].beats_only) continue;
      if (flushed(s, now)) continue;
      if (k >= 0 && k < CandBeats) begin
        beat.valid = 1'b1;
        beat.first = (k == 0);
        beat.beat = 6'(k);
        {beat.upper, beat.lower} = recs[s].cand[k];
        if (k == 0 && recs[s].present) begin
          token_valid = 1'b1;
          token       = recs[s].token;
        end
      end
      if (rel == readout + recs[s].met_offset && !recs[s].met_removed) begin
        met = recs[s].met;
        recs[s].met_cycle = now;
      end
    end

    // Add jets that come without jet_due_i
    if (spurious_permille != 0 && !jet_due && $urandom_range(999) < spurious_permille) begin
      jets     = make_jets($urandom_range(num_active - 1));
      jets.iso = make_iso();
      jets.tau = make_taus(1'b1);
      spurious_jets++;
    end
  endtask

  // Run one phase until every record has left
  task automatic run_phase(input string name, input int phase_latency, input int active,
                           input int stall_rate, input int stall_from_slot, input int stall_offset,
                           input int stall_cycles);
    int last_emit;
    phase_name = name;
    latency = phase_latency;
    num_active = active;
    stall_permille = stall_rate;
    sync_permille = (sync_slots.size() == 0) ? 8 : 0;
    start_cycle = cycle + 2;
    stall_start    = (stall_cycles > 0) ?
        start_cycle + SlotCycles * stall_from_slot + latency + stall_offset : -1;
    stall_length = stall_cycles;
    stall_slot = (stall_cycles > 0) ? stall_from_slot : -1;
    sync_cycles.delete();
    foreach (sync_slots[i]) sync_cycles.push_back(planned_start(sync_slots[i]) + sync_offsets[i]);
    started_at.delete();
    sync_sent.delete();
    recs.delete();
    release_cycle.delete();
    waiting.delete();
    for (int s = 0; s < num_active; s++) begin
      bit present = 1'b1;
      bit only_beats = 1'b0;
      foreach (missing[i]) if (missing[i] == s) present = 1'b0;
      foreach (beats_only[i]) begin
        if (beats_only[i] == s) begin
          present = 1'b0;
          only_beats = 1'b1;
        end
      end
      recs[s] = make_record(s, present, only_beats);
      foreach (no_met[i]) if (no_met[i] == s) recs[s].met_removed = 1'b1;
      foreach (no_jets[i]) if (no_jets[i] == s) recs[s].jets_removed = 1'b1;
      if (met_at.exists(s)) recs[s].met_offset = met_at[s];
    end
    clear_cycle = (clear_slot >= 0) ? emit_cycle(clear_slot) + clear_offset : -1;
    apply_clear();
    cur                  = -1;
    whole                = 0;
    cut_records          = 0;
    drop_records         = 0;
    empties              = 0;
    starts_at_emit       = 0;
    dropped_reported     = 0;
    prev_cut_reported    = 0;
    late_sums            = 0;
    sums_lost_sent       = 0;
    full_releases        = 0;
    jet_records          = 0;
    jets_missing_sent    = 0;
    cuts_on_jets         = 0;
    cuts_on_event_sums   = 0;
    event_sums_sent      = 0;
    track_saturated_sent = 0;
    spurious_jets        = 0;
    iso_filled_sent      = 0;
    iso_zero_sent        = 0;
    iso_unlocked_sent    = 0;
    iso_without_jets     = 0;
    cuts_on_iso          = 0;
    tau_filled_sent      = 0;
    tau_both_sent        = 0;
    tau_zero_sent        = 0;
    tau_unlocked_sent    = 0;
    tau_without_jets     = 0;
    tau_stale_hidden     = 0;
    cuts_on_tau          = 0;
    chain_flags_sent     = 0;
    chain_flags_lost     = 0;
    ht_saturated_sent    = 0;
    ht_edge_sent         = 0;
    last_emit            = start_cycle + SlotCycles * (num_active - 1) + latency;

    while (cycle <= last_emit || cur >= 0 || waiting.size() != 0) begin
      @(posedge clk);
      #1;
      cycle++;
      drive(cycle, 1'b1);
      @(negedge clk);
      model_step(cycle);
      if (cycle > MaxCycles) $fatal(1, "tb_ym_out_pack: %s hung at cycle %0d", name, cycle);
    end
    for (int i = 0; i < GapCycles; i++) begin
      @(posedge clk);
      #1;
      cycle++;
      drive(cycle, 1'b0);
      @(negedge clk);
      model_step(cycle);
    end
    if (busy !== 1'b0) begin
      errors++;
      $error("%s: busy still set after the last record", name);
    end
    $display(
        "tb_ym_out_pack: %s: L %0d, %0d slots, %0d whole, %0d cut, %0d dropped, %0d empty, %0d started at release, %0d sums beats after the next MET, %0d with sums lost",
        name, latency, num_active, whole, cut_records, drop_records, empties, starts_at_emit,
        late_sums, sums_lost_sent);
    $display(
        "tb_ym_out_pack: %s: %0d records with jets, %0d without, %0d cut on a jet beat, %0d cut on the event-sums beat, %0d jets without jet_due_i",
        name, jet_records, jets_missing_sent, cuts_on_jets, cuts_on_event_sums, spurious_jets);
    $display("tb_ym_out_pack: %s: %0d event-sums beats with sums, %0d of them with trk_saturated",
             name, event_sums_sent, track_saturated_sent);
    $display(
        "tb_ym_out_pack: %s: %0d event-sums beats with a merged HT field saturated, %0d with one at the edge of its field and none saturated",
        name, ht_saturated_sent, ht_edge_sent);
    $display(
        "tb_ym_out_pack: %s: %0d isolation beats with entries, %0d zero (%0d unlocked), %0d cut on the isolation beat, %0d chain vertex flags sent, %0d lost with the sums",
        name, iso_filled_sent, iso_zero_sent, iso_unlocked_sent, cuts_on_iso, chain_flags_sent,
        chain_flags_lost);
    $display(
        "tb_ym_out_pack: %s: %0d tau beats with taus (%0d with both), %0d zero (%0d unlocked, %0d without jets, %0d of them over a stored tau beat), %0d cut on the tau beat",
        name, tau_filled_sent, tau_both_sent, tau_zero_sent, tau_unlocked_sent, tau_without_jets,
        tau_stale_hidden, cuts_on_tau);
  endtask

  function automatic void expect_count(input string what, input int actual, input int low,
                                       input int high);
    if (actual < low || actual > high) begin
      errors++;
      $error("%s: %s is %0d, expected %0d to %0d", phase_name, what, actual, low, high);
    end
  endfunction

  // Check the planned starts and the records that carry sync_error
  task automatic check_syncs();
    foreach (sync_slots[i]) begin
      int slot = sync_slots[i];
      int actual = started_at.exists(slot) ? started_at[slot] : -1;
      if (actual != planned_start(slot)) begin
        errors++;
        $error("%s: record %0d started in cycle %0d, planned %0d", phase_name, slot, actual,
               planned_start(slot));
      end
    end
    foreach (sync_expected[i]) begin
      if (!sync_sent.exists(sync_expected[i])) begin
        errors++;
        $error("%s: record %0d was not sent with its header", phase_name, sync_expected[i]);
      end
    end
    // Skip record 0, which can take a sync left pending by the phase before
    foreach (sync_sent[slot]) begin
      bit expected = 1'b0;
      if (slot == 0) continue;
      foreach (sync_expected[i]) if (sync_expected[i] == slot) expected = 1'b1;
      if (sync_sent[slot] !== expected) begin
        errors++;
        $error("%s: record %0d sent sync_error %b, expected %b", phase_name, slot, sync_sent[slot],
               expected);
      end
    end
    $display("tb_ym_out_pack: %s: sync_error checked in %0d headers, %0d of them set", phase_name,
             sync_sent.size(), sync_expected.size());
  endtask

  initial begin
    string cases;
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "tb_ym_out_pack: +cases=DIR is missing");
    void'($urandom(mix_seed(6)));
    ht_state  = mix_seed(ht_state);
    jet_state = mix_seed(jet_state);
    check_crc_vectors({cases, "/record_crc.txt"});
    if (RecordBeats != FormatBeats || BeatJets != FormatJetBeat || JetBeats != 2 ||
        BeatEventSums != FormatEventSumsBeat || BeatIso != FormatIsoBeat ||
        BeatTau != FormatTauBeat || BeatTrailer != FormatBeats - 1 || $bits(
            ym_iso_t
        ) != IsoEntryW || NumTaus != FormatTaus || $bits(
            ym_tau_t
        ) != TauEntryW || RecordVersion != FormatVersion || NumRecordSlots != StorageSlots) begin
      errors++;
      $error("package record layout differs from the 57-beat format of release 1.7");
    end

    static_cfg           = '0;
    static_cfg.chain_pos = 3'd5;
    static_cfg.latency   = 9'(LatencyDefault);
    drive(0, 1'b0);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Random stalls within the budget, one slot without a token. Records 3 to
    // 5 carry merged HT sums at the edges of their fields, one past them and
    // at the largest sums of a chain of eight.
    missing = '{7};
    ht_case[3] = HtAtEdge;
    ht_case[4] = HtPastEdge;
    ht_case[5] = HtReachable;
    run_phase("random stalls", LatencyDefault, 40, 100, 0, 0, 0);
    expect_count("whole records", whole, 40, 40);
    expect_count("cuts and drops", cut_records + drop_records, 0, 0);
    expect_count("empty records", empties, 1, 1);
    expect_count("starts at release", starts_at_emit, 1, 40);
    expect_count("late sums beats", late_sums, 1, 40);
    expect_count("event-sums beats with sums", event_sums_sent, 39, 39);
    expect_count("event-sums beats with trk_saturated", track_saturated_sent, 1, 38);
    expect_count("isolation beats with entries", iso_filled_sent, 1, 39);
    expect_count("isolation beats of unlocked events", iso_unlocked_sent, 1, 39);
    expect_count("tau beats with taus", tau_filled_sent, 1, 39);
    expect_count("tau beats with both taus", tau_both_sent, 1, 39);
    expect_count("tau beats of unlocked events", tau_unlocked_sent, 1, 39);
    expect_count("chain vertex flags sent", chain_flags_sent, 1, 39);
    expect_count("event-sums beats with HT saturated", ht_saturated_sent, 2, 38);
    expect_count("event-sums beats with HT at the edge", ht_edge_sent, 1, 38);
    ht_case.delete();

    missing.delete();
    run_phase("shortest latency", LatencyMin, 12, 100, 0, 0, 0);
    expect_count("whole records", whole, 12, 12);
    run_phase("longest latency", LatencyMax, 12, 100, 0, 0, 0);
    expect_count("whole records", whole, 12, 12);

    // A 110-cycle stall with no later slot needing the storage
    run_phase("110-cycle stall", LatencyDefault, 10, 0, 7, 30, 110);
    expect_count("whole records", whole, 10, 10);
    expect_count("late sums beats", late_sums, 1, 10);

    // Slot counts that wrap from 65535 to 0 within the phase
    slot_base = 65536 - 20;
    missing   = '{25};
    run_phase("slot count wrap", LatencyMax, 40, 100, 0, 0, 0);
    expect_count("whole records", whole, 40, 40);
    expect_count("empty records", empties, 1, 1);
    slot_base = 0;

    // A long stall while the slots go on
    missing   = '{9};
    run_phase("long stall", LatencyDefault, 16, 0, 6, 10, 200);
    expect_count("cut records", cut_records, 1, 16);
    expect_count("dropped records", drop_records, 1, 16);
    expect_count("headers with dropped records", dropped_reported, 1, 16);
    expect_count("status beats with prev_truncated", prev_cut_reported, 1, 16);

    // A cut record still on the bus when the next event of its storage arrives
    missing.delete();
    run_phase("stall past the next token", LatencyDefault, 10, 0, 3, 10, 130);
    expect_count("cut records", cut_records, 2, 2);
    expect_count("whole records", whole, 8, 8);
    expect_count("dropped records", drop_records, 0, 0);
    expect_count("empty records", empties, 0, 0);

    // A clear while record 4 is on the bus. Its sums come in the clear cycle
    // and are kept, records 5 and 6 are lost whole, and record 9 never gets
    // its MET.
    clear_slot   = 4;
    clear_offset = 30;
    met_at[4]    = PipeDepth + clear_offset;
    no_met       = '{9};
    run_phase("clear with a record on the bus", LatencyDefault, 12, 0, 0, 0, 0);
    expect_count("whole records", whole, 12, 12);
    expect_count("empty records", empties, 2, 2);
    expect_count("records with sums lost", sums_lost_sent, 1, 1);
    expect_count("releases of full records", full_releases, 10, 10);
    met_at.delete();
    no_met.delete();

    // A clear while record 5 is on the bus and records 6 and 7 wait behind a
    // stall. All three are sent whole; the MET of record 7 comes after the
    // clear, so its sums are lost.
    clear_slot   = 7;
    clear_offset = 5;
    met_at[7]    = PipeDepth + 24;
    run_phase("clear with two records waiting", LatencyDefault, 8, 0, 5, 10, 150);
    expect_count("whole records", whole, 8, 8);
    expect_count("cuts and drops", cut_records + drop_records, 0, 0);
    expect_count("empty records", empties, 0, 0);
    expect_count("records with sums lost", sums_lost_sent, 1, 1);
    met_at.delete();

    // A clear while the beats of event 4 are written, and event 3 waits for
    // its release. Both are lost; the rest of the beats of event 4 still come
    // and must be ignored. Record 2 is released before the clear and its MET
    // would come after it, so its sums are lost.
    clear_slot   = 4;
    clear_offset = OffCandOut + 20 - PipeDepth;
    flush_lost   = 1'b0;
    met_at[2]    = MetLatest;
    run_phase("clear while a record is assembled", LatencyDefault, 10, 0, 0, 0, 0);
    expect_count("whole records", whole, 10, 10);
    expect_count("empty records", empties, 2, 2);
    expect_count("records with sums lost", sums_lost_sent, 1, 1);
    expect_count("releases of full records", full_releases, 8, 8);
    met_at.delete();
    flush_lost = 1'b1;

    // A clear in the release cycle of record 4, with its MET in the cycle
    // after. Record 4 is sent whole without its sums, and record 5 is lost.
    clear_slot   = 4;
    clear_offset = 0;
    met_at[4]    = PipeDepth + 1;
    run_phase("clear in the release cycle", LatencyDefault, 10, 0, 0, 0, 0);
    expect_count("whole records", whole, 10, 10);
    expect_count("empty records", empties, 1, 1);
    expect_count("records with sums lost", sums_lost_sent, 1, 1);
    expect_count("releases of full records", full_releases, 9, 9);
    met_at.delete();
    clear_slot    = -1;

    // A MET that misses the sums beat of record 3 but comes before its
    // event-sums beat leaves both beats without sums. The MET of record 5
    // comes in the cycle its sums beat is loaded and goes straight through.
    // Both METs carry the chain vertex flag, which only record 5 may send.
    met_at[3]     = PipeDepth + CandBeats + 3;
    met_at[5]     = PipeDepth + CandBeats;
    chain_flagged = '{3, 5};
    run_phase("MET after the sums beat", LatencyDefault, 8, 0, 0, 0, 0);
    expect_count("whole records", whole, 8, 8);
    expect_count("records with sums lost", sums_lost_sent, 1, 1);
    expect_count("chain vertex flags lost with the sums", chain_flags_lost, 1, 1);
    expect_count("chain vertex flags sent", chain_flags_sent, 1, 8);
    met_at.delete();
    chain_flagged.delete();

    // Beats of event 5 without their token, and a MET for them, while record
    // 4 is sent; record 7 never gets its MET
    beats_only = '{5};
    no_met     = '{7};
    run_phase("beats without a token", LatencyDefault, 10, 0, 0, 0, 0);
    expect_count("whole records", whole, 10, 10);
    expect_count("empty records", empties, 1, 1);
    expect_count("records with sums lost", sums_lost_sent, 1, 1);
    beats_only.delete();
    no_met.delete();

    // Jets without jet_due_i change nothing
    spurious_permille = 300;
    run_phase("jets without jet_due", LatencyDefault, 20, 100, 0, 0, 0);
    expect_count("whole records", whole, 20, 20);
    expect_count("records with jets", jet_records, 20, 20);
    expect_count("jets without jet_due_i", spurious_jets, 100, MaxCycles);
    spurious_permille = 0;

    // jet_due_i without jets gives zero jet beats
    no_jets = '{2, 5};
    missing = '{7};
    run_phase("jet_due without jets", LatencyDefault, 10, 0, 0, 0, 0);
    expect_count("whole records", whole, 10, 10);
    expect_count("empty records", empties, 1, 1);
    expect_count("records without jets", jets_missing_sent, 2, 2);
    expect_count("records with jets", jet_records, 7, 7);
    expect_count("isolation beats without jets", iso_without_jets, 2, 2);
    expect_count("tau beats without jets", tau_without_jets, 2, 2);
    no_jets.delete();
    missing.delete();

    // A clear after the jets of record 4 empties it. Records 6 and 7 were
    // read out before the clear and come after it without their jets.
    clear_slot   = 4;
    clear_offset = OffJets + 4 - PipeDepth;
    run_phase("clear after the jets", LatencyDefault, 10, 0, 0, 0, 0);
    expect_count("whole records", whole, 10, 10);
    expect_count("empty records", empties, 2, 2);
    expect_count("records without jets", jets_missing_sent, 2, 2);
    expect_count("isolation beats without jets", iso_without_jets, 2, 2);
    expect_count("tau beats without jets", tau_without_jets, 2, 2);
    clear_slot   = -1;

    // At L 384 the read-out of slot 5 starts at phase 36. Its jets are lost
    // and the clear lands in its release cycle, so record 5 is kept and sent
    // with a zero tau beat while its storage still holds the tau beat of slot
    // 1. Record 6 is lost, and records 7 to 9 come without their jets.
    tau_full     = '{1, 5};
    no_jets      = '{5};
    clear_slot   = 5;
    clear_offset = 0;
    run_phase("clear at the release of a record without jets", LatencyDefault, 10, 0, 0, 0, 0);
    expect_count("whole records", whole, 10, 10);
    expect_count("empty records", empties, 1, 1);
    expect_count("records without jets", jets_missing_sent, 4, 4);
    expect_count("tau beats without jets", tau_without_jets, 4, 4);
    expect_count("tau beats hidden over a stored one", tau_stale_hidden, 1, 4);
    if (recs[5].lost || recs[5].jets_taken || !recs[1].jets_taken || recs[1].tau_beat == '0) begin
      errors++;
      $error("%s: record 5 is not a kept record without jets over the taus of slot 1", phase_name);
    end
    tau_full.delete();
    no_jets.delete();
    clear_slot = -1;

    // Record 3 stalls on its first jet beat past the jets of slot 7, which
    // uses the same storage, and is cut there
    run_phase("cut on the first jet beat", LatencyDefault, 10, 0, 3, FormatJetBeat, 200);
    expect_count("cuts on a jet beat", cuts_on_jets, 1, 1);
    expect_count("dropped records", drop_records, 1, 10);
    run_phase("cut on the second jet beat", LatencyDefault, 10, 0, 3, FormatJetBeat + 1, 100);
    expect_count("cuts on a jet beat", cuts_on_jets, 1, 1);

    // Bursts at the budget of 67 stall cycles and past it. After 68 the
    // trailer is on the bus at the deadline, so 69 is the first to cut, on the
    // tau beat, 70 cuts on the isolation beat and 71 on the event-sums beat.
    run_phase("67-cycle burst", LatencyDefault, 12, 0, 4, 10, 67);
    expect_count("whole records", whole, 12, 12);
    expect_count("cuts and drops", cut_records + drop_records, 0, 0);
    run_phase("68-cycle burst", LatencyDefault, 12, 0, 4, 10, 68);
    expect_count("whole records", whole, 12, 12);
    expect_count("cuts and drops", cut_records + drop_records, 0, 0);
    run_phase("69-cycle burst", LatencyDefault, 12, 0, 4, 10, 69);
    expect_count("whole records", whole, 11, 11);
    expect_count("dropped records", drop_records, 0, 0);
    expect_count("cuts on the tau beat", cuts_on_tau, 1, 1);
    run_phase("70-cycle burst", LatencyDefault, 12, 0, 4, 10, 70);
    expect_count("whole records", whole, 11, 11);
    expect_count("dropped records", drop_records, 0, 0);
    expect_count("cuts on the isolation beat", cuts_on_iso, 1, 1);
    run_phase("71-cycle burst", LatencyDefault, 12, 0, 4, 10, 71);
    expect_count("whole records", whole, 11, 11);
    expect_count("dropped records", drop_records, 0, 0);
    expect_count("cuts on the event-sums beat", cuts_on_event_sums, 1, 1);

    // Seven stall cycles in every slot keep up, eight fall behind
    stall_per_slot = 7;
    run_phase("7 stall cycles per slot", LatencyDefault, 80, 0, 0, 0, 0);
    expect_count("whole records", whole, 80, 80);
    stall_per_slot = 8;
    run_phase("8 stall cycles per slot", LatencyDefault, 80, 0, 0, 0, 0);
    expect_count("cuts and drops", cut_records + drop_records, 1, 80);
    stall_per_slot = 0;

    // Clears at random points, under random stalls and at each latency
    for (int pass = 0; pass < 6; pass++) begin
      int phase_latency;
      phase_latency = (pass % 3 == 0) ? LatencyMin : (pass % 3 == 1) ? LatencyDefault : LatencyMax;
      clear_slot    = 2 + $urandom_range(12);
      clear_offset  = $urandom_range(2 * SlotCycles + SlotCycles / 2) - 2 * SlotCycles;
      flush_lost    = pass < 3;
      run_phase("random clear", phase_latency, 20, 100, 0, 0, 0);
      expect_count("whole records", whole, 20, 20);
      expect_count("empty records", empties, 1, 2);
    end
    clear_slot    = -1;
    flush_lost    = 1'b1;

    // Syncs around starts on an idle bus. The timer reports a sync pulse one
    // cycle late, so the reports at offsets -2, -1, 0 and +1 from the start
    // stand for pulses 3, 2 and 1 cycles before the start and in the start
    // cycle. Only the last counts toward the next record. Record 11 is empty
    // and passes the sync of its start cycle on to record 12.
    missing       = '{11};
    sync_slots    = '{2, 4, 6, 8, 11};
    sync_offsets  = '{-2, -1, 0, 1, 0};
    sync_expected = '{2, 4, 6, 9, 12};
    run_phase("syncs around starts on an idle bus", LatencyDefault, 14, 0, 0, 0, 0);
    expect_count("whole records", whole, 14, 14);
    expect_count("empty records", empties, 1, 1);
    expect_count("starts at release", starts_at_emit, 14, 14);
    check_syncs();
    missing.delete();

    // Syncs around starts behind a 60-cycle stall in record 2, which makes
    // records 3 to 10 start in the cycle the trailer before them is accepted.
    // The report at offset 0 from the start of record 7 stands for a pulse
    // one cycle before the trailer of record 6 is accepted.
    sync_slots    = '{3, 5, 7, 8};
    sync_offsets  = '{-2, -1, 0, 1};
    sync_expected = '{3, 5, 7, 9};
    run_phase("syncs around starts behind a stall", LatencyDefault, 12, 0, 2, 10, 60);
    expect_count("whole records", whole, 12, 12);
    expect_count("cuts and drops", cut_records + drop_records, 0, 0);
    expect_count("starts at release", starts_at_emit, 4, 4);
    check_syncs();
    sync_slots.delete();
    sync_offsets.delete();
    sync_expected.delete();

    if (errors != 0) $fatal(1, "tb_ym_out_pack: %0d errors", errors);
    $display("PASS tb_ym_out_pack");
    $finish;
  end

  // Watchdog
  initial begin
    #(20 * MaxCycles);
    $fatal(1, "tb_ym_out_pack: watchdog expired");
  end

endmodule

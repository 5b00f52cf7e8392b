// Record store of the packer

module ym_out_store
  import ym_pkg::*;
#(
    parameter type cand_beat_t = ym_pkg::ym_cand_beat_t,
    parameter type token_t = ym_pkg::ym_token_t,
    parameter type met_t = ym_pkg::ym_met_t,
    parameter type jets_t = ym_pkg::ym_jets_t,
    parameter type entry_t = logic,
    localparam int unsigned LabelW = $clog2(NumRecordSlots),
    localparam int unsigned BeatW = $clog2(RecordBeats)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     pipe_clear_i,
    input  ym_sched_t                                sched_i,
    input  cand_beat_t                               beat_i,
    input  logic                                     token_valid_i,
    input  token_t                                   token_i,
    input  met_t                                     met_i,
    input  logic                                     met_due_i,
    input  jets_t                                    jets_i,
    input  logic                                     jet_due_i,
    output entry_t              [NumRecordSlots-1:0] entry_o,
    output logic                                     emit_empty_o,
    output logic                                     live_o,
    input  logic                [        LabelW-1:0] send_label_i,
    input  logic                [         SlotW-1:0] send_slot_i,
    input  logic                                     send_empty_i,
    output ym_sums_beat_t                            send_sums_o,
    output logic                                     send_sums_present_o,
    output ym_event_sums_beat_t                      send_event_sums_o,
    output logic                                     send_jets_o,
    input  logic                                     read_i,
    input  logic                [        LabelW-1:0] read_label_i,
    input  logic                [         BeatW-1:0] read_beat_i,
    output logic                [       RecordW-1:0] read_data_o,
    input  logic                                     free_i,
    input  logic                                     drop_i,
    input  logic                [        LabelW-1:0] drop_label_i,
    input  logic                                     drop_empty_i
);

  localparam int unsigned NumEntries = NumRecordSlots;
  localparam int unsigned RamDepth = 64;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam logic [RamAddrW-1:0] JetWord = RamAddrW'(BeatJets - 1);
  localparam logic [RamAddrW-1:0] IsoWord = RamAddrW'(BeatIso - 1);
  localparam logic [RamAddrW-1:0] TauWord = RamAddrW'(BeatTau - 1);

  typedef logic [RecordW-1:0] beat_t;
  typedef logic [LabelW-1:0] label_t;

  typedef logic signed [HtSumXyW-1:0] ht_xy_t;
  typedef logic [HtSumPtW-1:0] ht_pt_t;

  // Largest values of the merged HT fields of the event-sums beat
  localparam ht_xy_t FieldXyMax = ht_xy_t'(2 ** (SumXyW - 1) - 1);
  localparam ht_xy_t FieldXyMin = -ht_xy_t'(2 ** (SumXyW - 1));
  localparam ht_pt_t FieldPtMax = ht_pt_t'(2 ** SumPtW - 1);

  typedef struct packed {
    ym_sums_t sums;
    logic     saturated;
  } field_sums_t;

  function automatic logic signed [SumXyW-1:0] clamp_xy(input ht_xy_t value);
    if (value > FieldXyMax) begin
      return SumXyW'(FieldXyMax);
    end
    if (value < FieldXyMin) begin
      return SumXyW'(FieldXyMin);
    end
    return SumXyW'(value);
  endfunction

  // Clamp the exact merged HT sums to the fields of the event-sums beat
  function automatic field_sums_t clamp_ht(input ym_ht_sums_t value);
    field_sums_t result;
    result.sums.px = clamp_xy(value.px);
    result.sums.py = clamp_xy(value.py);
    result.sums.sum = (value.sum > FieldPtMax) ? '1 : SumPtW'(value.sum);
    result.saturated = value.px > FieldXyMax || value.px < FieldXyMin || value.py > FieldXyMax ||
        value.py < FieldXyMin || value.sum > FieldPtMax;
    return result;
  endfunction

  // Jet beat with its reserved bits cleared
  function automatic beat_t jet_beat(input ym_jet_t [JetsPerBeat-1:0] jets);
    ym_jet_t [JetsPerBeat-1:0] fields;
    fields = jets;
    for (int unsigned j = 0; j < JetsPerBeat; j++) begin
      fields[j].reserved = '0;
    end
    return beat_t'(fields);
  endfunction

  // Isolation beat with its reserved bits cleared
  function automatic ym_iso_beat_t iso_beat(input ym_iso_t [NumIso-1:0] entries);
    ym_iso_beat_t fields;
    fields = entries;
    for (int unsigned i = 0; i < NumIso; i++) begin
      fields[i].reserved = '0;
    end
    return fields;
  endfunction

  // Tau beat with its reserved bits cleared
  function automatic beat_t tau_beat(input ym_tau_t [NumTaus-1:0] taus);
    ym_tau_t [NumTaus-1:0] fields;
    fields = taus;
    for (int unsigned t = 0; t < NumTaus; t++) begin
      fields[t].reserved = '0;
    end
    return beat_t'(fields);
  endfunction

  entry_t              [NumEntries-1:0] entry_q;
  logic                [NumEntries-1:0] live_q;
  logic                [NumEntries-1:0] unreleased_q;
  logic                [NumEntries-1:0] sums_open_q;
  logic                [NumEntries-1:0] sums_valid_q;
  logic                [NumEntries-1:0] jets_valid_q;
  ym_sums_beat_t       [NumEntries-1:0] sums_q;
  ym_sums_beat_t                        sums_in;
  ym_event_sums_beat_t [NumEntries-1:0] event_sums_q;
  ym_event_sums_beat_t                  event_sums_in;
  field_sums_t                          merged_ht;
  label_t                               write_label_q;
  logic                                 writing_q;
  logic                [NumEntries-1:0] clear_free;
  logic                                 prefetch_q;
  label_t                               prefetch_label_q;
  logic                                 jet_second_q;
  logic                                 iso_write_q;
  logic                                 tau_write_q;
  logic                                 jet_prefetch_q;
  label_t                               jet_label_q;
  beat_t                                jet_hold_q;
  ym_iso_beat_t                         iso_hold_q;
  beat_t                                tau_hold_q;

  logic                                 token_take;
  logic                                 beat_take;
  logic                                 met_open;
  logic                [     SlotW-1:0] met_owner_slot;
  logic                                 met_valid;
  logic                                 met_store;
  label_t                               token_label;
  label_t                               met_label;
  label_t                               emit_label;
  label_t                               jet_label;
  label_t                               write_label;
  logic                                 jet_open;
  logic                [     SlotW-1:0] jet_owner_slot;
  logic                                 jet_take;
  logic                [  RamAddrW-1:0] jet_addr;
  beat_t                                jet_wdata;
  logic                                 emit_live;
  logic                [     SlotW-1:0] emit_stored_slot;
  logic                [  RamAddrW-1:0] read_addr;
  beat_t               [NumEntries-1:0] ram_rdata;
  logic                [NumEntries-1:0] ram_read;
  logic                [NumEntries-1:0] ram_write;

  // Label the storage by the slot count mod 4. The labels stay in step across
  // the wrap from 65535 to 0, because 2^16 is a multiple of 4.
  assign token_label = token_i.slot[LabelW-1:0];
  assign met_label = met_i.slot[LabelW-1:0];
  assign emit_label = sched_i.emit_slot[LabelW-1:0];
  assign jet_label = jets_i.slot[LabelW-1:0];

  assign emit_live = live_q[emit_label];
  assign emit_stored_slot = entry_q[emit_label].slot;
  assign emit_empty_o = !(emit_live && (emit_stored_slot == sched_i.emit_slot));

  // Take nothing in the clear cycle, and beats only from their own token on
  assign token_take = token_valid_i && !pipe_clear_i;
  assign beat_take = beat_i.valid && !pipe_clear_i && (token_valid_i || writing_q);
  assign write_label = token_take ? token_label : write_label_q;

  // Take a MET only in the cycle the watchdog predicts it. A spurious MET valid
  // would otherwise write into a record that is already released and waiting
  // for its sums.
  assign met_valid = met_i.valid && met_due_i;

  // Keep sums only for the event that owns the storage, up to and including
  // the clear cycle
  assign met_open = sums_open_q[met_label];
  assign met_owner_slot = entry_q[met_label].slot;
  assign met_store = met_valid && met_open && (met_owner_slot == met_i.slot);

  // Sums and event-sums beats as the MET unit delivers them
  always_comb begin
    sums_in                   = '0;
    sums_in.local_sums        = met_i.local_sums;
    sums_in.merged            = met_i.merged;
    sums_in.mag               = met_i.met.mag;
    sums_in.angle             = met_i.met.angle;
    sums_in.mag_ovf           = met_i.met.mag_ovf;
    sums_in.saturated         = met_i.saturated;
    sums_in.merged_partial    = met_i.merged_partial;
    sums_in.incomplete        = met_i.incomplete;
    sums_in.head              = met_i.head;
    sums_in.chain_vtx_missing = met_i.vtx_missing;
  end

  // The merged HT fields saturate here, and ht_saturated tells that one of them
  // did. The local HT always fits its field.
  assign merged_ht = clamp_ht(met_i.merged_ht);

  always_comb begin
    event_sums_in               = '0;
    event_sums_in.merged_ht     = merged_ht.sums;
    event_sums_in.mht_mag       = met_i.mht.mag;
    event_sums_in.mht_angle     = met_i.mht.angle;
    event_sums_in.mht_ovf       = met_i.mht.mag_ovf;
    event_sums_in.ht_saturated  = merged_ht.saturated;
    event_sums_in.local_ht      = SumPtW'(met_i.local_ht.sum);

    event_sums_in.merged_trk    = met_i.merged_trk;
    event_sums_in.trkmet_mag    = met_i.trkmet.mag;
    event_sums_in.trkmet_angle  = met_i.trkmet.angle;
    event_sums_in.trkmet_ovf    = met_i.trkmet.mag_ovf;
    event_sums_in.trk_saturated = met_i.trk_saturated;
    event_sums_in.local_trk     = met_i.local_trk.sum;
  end

  // Take jets only in the cycle the watchdog predicts them, and only for a
  // record that is stored and not yet released
  assign jet_open = unreleased_q[jet_label];
  assign jet_owner_slot = entry_q[jet_label].slot;
  assign jet_take = jets_i.valid && jet_due_i && !pipe_clear_i && jet_open &&
      (jet_owner_slot == jets_i.slot);

  // Write the two jet beats, the isolation beat and the tau beat in consecutive
  // cycles, then read candidate beat 0 again. The RAM has one port, so the
  // read-ahead made after the candidate beats is repeated once these writes
  // are done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_second_q   <= 1'b0;
      iso_write_q    <= 1'b0;
      tau_write_q    <= 1'b0;
      jet_prefetch_q <= 1'b0;
      jet_label_q    <= '0;
    end else if (pipe_clear_i) begin
      jet_second_q   <= 1'b0;
      iso_write_q    <= 1'b0;
      tau_write_q    <= 1'b0;
      jet_prefetch_q <= 1'b0;
      jet_label_q    <= '0;
    end else begin
      jet_second_q   <= jet_take;
      iso_write_q    <= jet_second_q;
      tau_write_q    <= iso_write_q;
      jet_prefetch_q <= tau_write_q;
      if (jet_take) begin
        jet_label_q <= jet_label;
      end
    end
  end

  // Hold jet beat 1, the isolation beat and the tau beat for their writes
  always_ff @(posedge clk_i) begin
    if (jet_take) begin
      jet_hold_q <= jet_beat(jets_i.jet[NumJets-1:JetsPerBeat]);
      iso_hold_q <= iso_beat(jets_i.iso);
      tau_hold_q <= tau_beat(jets_i.tau);
    end
  end

  always_comb begin
    if (jet_second_q) begin
      jet_addr  = JetWord + 1'b1;
      jet_wdata = jet_hold_q;
    end else if (iso_write_q) begin
      jet_addr  = IsoWord;
      jet_wdata = beat_t'(iso_hold_q);
    end else if (tau_write_q) begin
      jet_addr  = TauWord;
      jet_wdata = tau_hold_q;
    end else begin
      jet_addr  = JetWord;
      jet_wdata = jet_beat(jets_i.jet[JetsPerBeat-1:0]);
    end
  end

  // Store the event fields, and the sums when they arrive
  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (token_take && token_label == label_t'(e)) begin
        entry_q[e] <= '{
            slot: token_i.slot,
            event_num: token_i.locked ? token_i.event_num : '0,
            locked: token_i.locked,
            bank: token_i.bank,
            late_commit: token_i.late_commit,
            vtx_missing: token_i.vtx_missing,
            vtx_z0: token_i.vtx_z0,
            link: token_i.link
        };
      end
      if (met_store && met_label == label_t'(e)) begin
        sums_q[e]       <= sums_in;
        event_sums_q[e] <= event_sums_in;
      end
    end
  end

  // A clear frees the storage of every event not yet released, so its release
  // sends an empty record. A record released in the clear cycle keeps it.
  for (genvar e = 0; e < NumEntries; e++) begin : g_clear_free
    assign clear_free[e] = pipe_clear_i && unreleased_q[e] &&
        !(sched_i.emit && emit_label == label_t'(e));
  end

  // Note per storage slot whether its record is still to be released and
  // whether its sums and jets have arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreleased_q <= '0;
      sums_open_q  <= '0;
      sums_valid_q <= '0;
      jets_valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (sched_i.emit && emit_label == label_t'(e)) begin
          unreleased_q[e] <= 1'b0;
        end
        if (met_store && met_label == label_t'(e)) begin
          sums_valid_q[e] <= 1'b1;
        end
        if (jet_take && jet_label == label_t'(e)) begin
          jets_valid_q[e] <= 1'b1;
        end
        if (pipe_clear_i) begin
          unreleased_q[e] <= 1'b0;
          sums_open_q[e]  <= 1'b0;
        end
        if (clear_free[e]) begin
          sums_valid_q[e] <= 1'b0;
          jets_valid_q[e] <= 1'b0;
        end
        if (token_take && token_label == label_t'(e)) begin
          unreleased_q[e] <= 1'b1;
          sums_open_q[e]  <= 1'b1;
          sums_valid_q[e] <= 1'b0;
          jets_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  // Follow the beat stream of the token's event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
    end else if (pipe_clear_i) begin
      writing_q <= 1'b0;
    end else if (token_valid_i) begin
      writing_q <= 1'b1;
    end else if (beat_take && beat_i.beat == BeatW'(CandBeats - 1)) begin
      writing_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_label_q    <= '0;
      prefetch_q       <= 1'b0;
      prefetch_label_q <= '0;
    end else if (pipe_clear_i) begin
      write_label_q    <= '0;
      prefetch_q       <= 1'b0;
      prefetch_label_q <= '0;
    end else begin
      if (token_take) begin
        write_label_q <= token_label;
      end
      prefetch_q       <= beat_take && (beat_i.beat == BeatW'(CandBeats - 1));
      prefetch_label_q <= write_label;
    end
  end

  // Sums beat of the record on the bus. A record whose sums never came,
  // because a clear or a fault removed them, sends a sums beat with only
  // sums_lost set. The bypass compares the record's own slot, which keeps the
  // stored slot of the MET's label out of this path.
  always_comb begin
    send_sums_o         = '0;
    send_sums_present_o = 1'b0;
    if (!send_empty_i) begin
      if (met_valid && met_i.slot == send_slot_i && sums_open_q[send_label_i]) begin
        send_sums_o         = sums_in;
        send_sums_present_o = 1'b1;
      end else if (sums_valid_q[send_label_i]) begin
        send_sums_o         = sums_q[send_label_i];
        send_sums_present_o = 1'b1;
      end else begin
        send_sums_o.sums_lost = 1'b1;
      end
    end
  end

  assign send_event_sums_o = event_sums_q[send_label_i];
  assign send_jets_o       = jets_valid_q[send_label_i];

  // Storage is in use from the token until the egress frees it, or until a
  // clear before its release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (free_i && send_label_i == label_t'(e)) begin
          live_q[e] <= 1'b0;
        end
        if (drop_i && drop_label_i == label_t'(e) && !drop_empty_i) begin
          live_q[e] <= 1'b0;
        end
        if (clear_free[e]) begin
          live_q[e] <= 1'b0;
        end
        if (token_take && token_label == label_t'(e)) begin
          live_q[e] <= 1'b1;
        end
      end
    end
  end

  // Word w of the storage holds record beat w + 1, so the read after beat b
  // fetches beat b + 2
  assign read_addr = RamAddrW'(read_beat_i + 1'b1);

  // Record storage, one RAM per label
  for (genvar e = 0; e < NumEntries; e++) begin : g_ram
    logic                 send_here;
    logic                 prefetch_here;
    logic                 beat_here;
    logic                 jet_here;
    logic  [RamAddrW-1:0] addr;
    beat_t                wdata;

    assign send_here = read_i && (read_label_i == label_t'(e));
    assign prefetch_here = (prefetch_q && (prefetch_label_q == label_t'(e))) ||
        (jet_prefetch_q && (jet_label_q == label_t'(e)));
    assign beat_here = beat_take && (write_label == label_t'(e));
    assign jet_here = (jet_take && (jet_label == label_t'(e))) ||
        ((jet_second_q || iso_write_q || tau_write_q) && (jet_label_q == label_t'(e)));
    assign ram_write[e] = beat_here || jet_here;
    assign ram_read[e] = send_here || prefetch_here;
    assign wdata = beat_here ? beat_t'({beat_i.upper, beat_i.lower}) : jet_wdata;

    always_comb begin
      if (beat_here) begin
        addr = beat_i.beat;
      end else if (jet_here) begin
        addr = jet_addr;
      end else if (send_here) begin
        addr = read_addr;
      end else begin
        addr = '0;
      end
    end

    ym_ram_1p #(
        .data_t(beat_t),
        .Depth (RamDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_write[e] || ram_read[e]),
        .we_i   (ram_write[e]),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(ram_rdata[e])
    );
  end

  assign read_data_o = ram_rdata[read_label_i];
  assign entry_o     = entry_q;
  assign live_o      = |live_q;

  logic unused_signals;
  assign unused_signals = ^{
    sched_i.running,
    sched_i.slot_start,
    sched_i.slot,
    sched_i.accept,
    sched_i.phase,
    sched_i.readout,
    sched_i.readout_slot,
    sched_i.topn_emit,
    sched_i.topn_emit_slot,
    beat_i.first,
    jets_i.exact,
    jets_i.ht
  };

  // Checks

  // Keep the slot count a multiple of the record slots at the wrap
  if (2 ** LabelW != NumEntries) begin : g_label_check
    $error("ym_out_store: %0d record slots is not a power of two", NumEntries);
  end

  // Keep every stored beat inside the RAM
  if (BeatTau > RamDepth) begin : g_depth_check
    $error("ym_out_store: beat %0d does not fit %0d RAM words", BeatTau, RamDepth);
  end

  if ($bits(ym_tau_t) * NumTaus != RecordW || $bits(ym_tau_t) != TauW) begin : g_tau_width_check
    $error("ym_out_store: %0d taus do not fill a %0d-bit beat", NumTaus, RecordW);
  end

`ifndef SYNTHESIS
  logic token_live;
  assign token_live = live_q[token_label];

  a_writer_finds_free_storage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_take |-> !token_live);

  a_beat_follows_token :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i |-> beat_i.valid && beat_i.first && (beat_i.beat == '0));

  logic [BeatW-1:0] following_beat;
  assign following_beat = beat_i.beat + 1'b1;

  a_beats_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i.valid && (beat_i.beat < BeatW'(CandBeats - 1)) && !pipe_clear_i |=>
      beat_i.valid && (beat_i.beat == $past(
      following_beat
  )));

  for (genvar e = 0; e < NumEntries; e++) begin : g_ram_check
    a_prefetch_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(g_ram[e].send_here && g_ram[e].prefetch_here));

    a_one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(g_ram[e].beat_here && g_ram[e].jet_here));
  end

  a_jet_writes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      jet_take |-> !jet_second_q && !iso_write_q && !tau_write_q);

  a_ram_single_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ram_write & ram_read) == '0);

  a_local_ht_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      met_valid |-> met_i.local_ht.sum <= FieldPtMax);

  a_clear_frees_unreleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_clear_i |=> unreleased_q == '0 && sums_open_q == '0 && !writing_q);
`endif

endmodule

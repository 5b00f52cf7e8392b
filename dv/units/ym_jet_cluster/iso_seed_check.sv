// Isolation seed reference

module iso_seed_check
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                pipe_clear_i,
    input ym_bank_t      [1:0] bank_i,
    input ym_cand_beat_t       weight_beat_i,
    input logic                weight_token_valid_i,
    input ym_token_t           weight_token_i,
    input ym_jets_t            jets_i
);

  localparam int unsigned NumKinds = 4;
  localparam int unsigned Quota[NumKinds] = '{0, NumIsoE, NumIsoG, NumIsoTau};
  localparam int unsigned FirstEntry[NumKinds] = '{0, 0, IsoFirstG, IsoFirstTau};

  typedef struct packed {
    ym_iso_kind_e         kind;
    logic [CandSlotW-1:0] slot;
  } seed_t;

  typedef seed_t [NumIso-1:0] seeds_t;

  logic filling;
  int unsigned beat;
  logic locked;
  ym_bank_t settings;
  int unsigned count[NumKinds];
  seeds_t building;
  seeds_t pending[$];
  seeds_t want;
  logic want_known;

  // Kind of one candidate by the rules of the isolation table
  function automatic ym_iso_kind_e kind_of(input ym_cand_t cand, input ym_bank_t bank);
    if (cand.ctype == CandCharged && cand.vertex && cand.em && cand.pt >= bank.iso_e_pt)
      return IsoElectron;
    if (cand.ctype == CandNeutral && cand.em && cand.pt >= bank.iso_g_pt) return IsoPhoton;
    if (cand.ctype == CandCharged && cand.vertex && !cand.em && cand.pt >= bank.iso_tau_pt)
      return IsoTau;
    return IsoNone;
  endfunction

  // Keep the first seeds of a kind up to its quota
  task automatic take_slot(input int unsigned slot, input ym_cand_t cand);
    ym_iso_kind_e kind;
    if (!jet_slot_filled(Cfg, slot)) return;
    kind = kind_of(cand, settings);
    if (kind == IsoNone || count[kind] >= Quota[kind]) return;
    building[FirstEntry[kind]+count[kind]] = '{kind: kind, slot: CandSlotW'(slot)};
    count[kind]++;
  endtask

  // Follow each taken event's fill and queue its seeds until its jets come
  always @(posedge clk_i) begin
    if (!rst_ni || pipe_clear_i) begin
      filling = 1'b0;
      pending.delete();
    end else begin
      if (jets_i.valid && pending.size() != 0) void'(pending.pop_front());
      if (weight_token_valid_i) begin
        filling  = 1'b1;
        beat     = 0;
        locked   = weight_token_i.locked;
        settings = bank_i[weight_token_i.bank];
        building = '0;
        foreach (count[k]) count[k] = 0;
      end
      if (filling) begin
        if (locked) begin
          take_slot(2 * beat, weight_beat_i.lower);
          take_slot(2 * beat + 1, weight_beat_i.upper);
        end
        if (beat == CandBeats - 1) begin
          pending.push_back(building);
          filling = 1'b0;
        end
        beat++;
      end
    end
  end

  assign want_known = pending.size() != 0;
  assign want = want_known ? pending[0] : '0;

  // Compare the kind and slot of every entry at the jets
  for (genvar i = 0; i < NumIso; i++) begin : g_entry
    a_iso_seed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      jets_i.valid |-> want_known && jets_i.iso[i].kind == want[i].kind &&
        jets_i.iso[i].slot == want[i].slot);
  end

endmodule

// Jet unit input streams for the proofs

module jet_streams_fv
  import ym_pkg::*;
#(
    parameter int unsigned AgeW = 7
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          pipe_clear_i,
    input ym_cand_beat_t weight_beat_i,
    input logic          weight_token_valid_i,
    input ym_cand_beat_t cand_beat_i,
    input logic          cand_token_valid_i,

    output logic            event_take_o,
    output logic            cand_take_o,
    output logic            quiet_o,
    output logic            cand_quiet_o,
    output logic [AgeW-1:0] since_token_o,
    output logic [AgeW-1:0] since_cand_o
);

  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam int unsigned LastBeat = CandBeats - 1;
  localparam int unsigned CandDelay = OffCandOut - OffCandIn;

  logic            quiet_q;
  logic            cand_quiet_q;
  logic [AgeW-1:0] since_token_q;
  logic [AgeW-1:0] since_cand_q;

  // Count cycles since each token. A clear does not move the tokens, but the
  // streams of the event it loses are no longer bound to them.
  assign event_take_o = weight_token_valid_i && !pipe_clear_i;
  assign cand_take_o  = cand_token_valid_i && !pipe_clear_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_token_q <= AgeMax;
      since_cand_q  <= AgeMax;
      quiet_q       <= 1'b0;
      cand_quiet_q  <= 1'b0;
    end else begin
      if (weight_token_valid_i) begin
        since_token_q <= AgeW'(1);
      end else if (since_token_q != AgeMax) begin
        since_token_q <= since_token_q + 1'b1;
      end
      if (cand_token_valid_i) begin
        since_cand_q <= AgeW'(1);
      end else if (since_cand_q != AgeMax) begin
        since_cand_q <= since_cand_q + 1'b1;
      end
      quiet_q      <= pipe_clear_i || (quiet_q && !event_take_o);
      cand_quiet_q <= pipe_clear_i || (cand_quiet_q && !cand_take_o);
    end
  end

  assign quiet_o       = quiet_q;
  assign cand_quiet_o  = cand_quiet_q;
  assign since_token_o = since_token_q;
  assign since_cand_o  = since_cand_q;

`ifdef FORMAL
  // Send one weight token per slot with its 48 beats, and the rotation's token
  // with its own 48 beats 24 cycles later. After a clear, the streams of the lost
  // event may still come or stop.
  always_comb begin
    if (weight_token_valid_i) begin
      assume (since_token_q >= AgeW'(SlotCycles));
      assume (weight_beat_i.valid && weight_beat_i.first && weight_beat_i.beat == '0);
    end else if (!quiet_q && since_token_q <= AgeW'(LastBeat)) begin
      assume (weight_beat_i.valid && !weight_beat_i.first);
      assume (weight_beat_i.beat == 6'(since_token_q));
    end else if (!quiet_q) begin
      assume (!weight_beat_i.valid);
    end

    if (!quiet_q) begin
      assume (cand_token_valid_i == (since_token_q == AgeW'(CandDelay)));
    end else if (cand_token_valid_i) begin
      assume (since_token_q == AgeW'(CandDelay));
    end

    if (cand_token_valid_i) begin
      assume (cand_beat_i.valid && cand_beat_i.first && cand_beat_i.beat == '0);
    end else if (!cand_quiet_q && since_cand_q <= AgeW'(LastBeat)) begin
      assume (cand_beat_i.valid && !cand_beat_i.first);
      assume (cand_beat_i.beat == 6'(since_cand_q));
    end else if (!cand_quiet_q) begin
      assume (!cand_beat_i.valid);
    end
  end
`endif

endmodule

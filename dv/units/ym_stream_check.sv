// Stream accounting checks of the packer unit tests

module ym_stream_check #(
    parameter int unsigned NumBeats   = 56,
    parameter int unsigned MaxWaiting = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic release_i,
    input logic drop_i,
    input logic tvalid_i,
    input logic tready_i,
    input logic tlast_i
);

  localparam int unsigned OwedW = $clog2(MaxWaiting + 2) + 1;
  localparam int unsigned SentW = $clog2(NumBeats);
  localparam logic [SentW-1:0] LastSent = SentW'(NumBeats - 1);
  localparam logic [OwedW-1:0] MaxOwed = OwedW'(MaxWaiting);

  logic             in_record_q;
  logic             last_q;
  logic             drop_q;
  logic [OwedW-1:0] owed_q;
  logic [SentW-1:0] sent_q;
  logic             offer;
  logic             last_accepted;

  assign offer = tvalid_i && !in_record_q;
  assign last_accepted = tvalid_i && tready_i && tlast_i;

  // Follow the records on the bus, and count the releases that have not yet
  // left as a record or a drop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
      last_q      <= 1'b0;
      drop_q      <= 1'b0;
      owed_q      <= '0;
      sent_q      <= '0;
    end else begin
      if (last_accepted) begin
        in_record_q <= 1'b0;
      end else if (tvalid_i) begin
        in_record_q <= 1'b1;
      end
      last_q <= last_accepted;
      drop_q <= drop_i;
      owed_q <= owed_q + OwedW'(release_i) - OwedW'(offer) - OwedW'(drop_i);
      if (tvalid_i && tready_i) begin
        sent_q <= tlast_i ? '0 : sent_q + 1'b1;
      end
    end
  end

  // Let each release leave as exactly one record or one drop. The bus idles
  // with a release owed only in a cycle that drops a record, and a record
  // that is not offered at its release follows an accepted trailer or a drop.
  a_owed_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= MaxOwed + OwedW'(last_q));

  a_owed_on_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q == '0 || tvalid_i || drop_i);

  a_offer_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer |-> release_i || last_q || drop_q);

  a_trailer_in_reach :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tlast_i |-> sent_q < LastSent);

  a_trailer_after_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && tlast_i |-> sent_q != '0);

endmodule

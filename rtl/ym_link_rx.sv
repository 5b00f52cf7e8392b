// Input link frame receiver

module ym_link_rx
  import ym_pkg::*;
#(
    parameter int unsigned LinkCap = MaxLinkCap,
    parameter type rx_t = ym_pkg::ym_rx_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  logic [      2:0] link_id_i,
    input  logic [      7:0] timeout_i,
    input  logic [WordW-1:0] tdata_i,
    input  logic             tvalid_i,
    output logic             tready_o,
    input  logic             tlast_i,
    input  logic             tuser_i,
    output rx_t              rx_o
);

  localparam int unsigned CrcW = 32;
  localparam int unsigned GapW = 8;
  localparam logic [CrcW-1:0] CrcInit = '1;

  typedef enum logic [1:0] {
    StateHunt,
    StateObject,
    StateTrailer
  } state_e;

  logic                word_valid_q;
  logic                word_last_q;
  logic                word_user_q;
  logic   [ WordW-1:0] word_data_q;

  state_e              state_q;
  state_e              state_d;
  logic   [CountW-1:0] index_q;
  logic   [CountW-1:0] index_d;
  logic   [CountW-1:0] last_index_q;
  logic   [CountW-1:0] last_index_d;
  logic                overcap_q;
  logic                overcap_d;
  logic   [  GapW-1:0] gap_q;
  logic   [  GapW-1:0] gap_d;
  logic   [  CrcW-1:0] crc_q;
  logic   [  CrcW-1:0] crc_d;
  logic   [  CrcW-1:0] crc_seed;
  logic   [  CrcW-1:0] crc_next;
  logic                crc_load;

  rx_t                 rx_d;
  rx_t                 rx_q;

  logic                header_valid;
  logic   [CountW-1:0] header_count;
  logic                header_overcap;
  logic                crc_match;
  logic                gap_expired;

  // Take a word every cycle once out of reset
  assign tready_o = rst_ni;

  // Register the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
      word_user_q  <= 1'b0;
    end else begin
      word_valid_q <= tvalid_i;
      word_last_q  <= tlast_i;
      word_user_q  <= tuser_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tvalid_i) begin
      word_data_q <= tdata_i;
    end
  end

  // Decode the word
  assign header_valid = word_user_q && !word_last_q && word_data_q[63:48] == HeaderMarker &&
      word_data_q[42:40] == link_id_i;
  assign header_count = word_data_q[CountW-1:0];
  assign header_overcap = header_count > CountW'(LinkCap);
  assign crc_match = (crc_q ^ CrcInit) == word_data_q[CrcW-1:0];
  assign gap_expired = gap_q >= timeout_i;

  // Frame check sequence
  assign crc_seed = crc_load ? CrcInit : crc_q;

  ym_crc32 #(
      .DataW(WordW)
  ) u_crc32 (
      .crc_i (crc_seed),
      .data_i(word_data_q),
      .crc_o (crc_next)
  );

  // Parse one word
  always_comb begin
    state_d      = state_q;
    index_d      = index_q;
    last_index_d = last_index_q;
    overcap_d    = overcap_q;
    gap_d        = gap_q;
    crc_d        = crc_q;
    crc_load     = 1'b0;
    rx_d         = '0;

    // Act on the word by the position it takes
    if (word_valid_q) begin
      gap_d = '0;
      unique case (state_q)
        StateHunt: begin
          rx_d.garbage = !header_valid;
        end
        StateObject: begin
          if (header_valid || word_last_q) begin
            rx_d.done              = 1'b1;
            rx_d.fault.short_frame = !overcap_q;
            state_d                = StateHunt;
          end else begin
            rx_d.obj       = 1'b1;
            rx_d.obj_index = index_q;
            rx_d.obj_data  = word_data_q;
            crc_d          = crc_next;
            index_d        = index_q + 1'b1;
            if (index_q == last_index_q) begin
              state_d = StateTrailer;
            end
          end
        end
        StateTrailer: begin
          rx_d.done = 1'b1;
          state_d   = StateHunt;
          if (header_valid || !word_last_q) begin
            rx_d.fault.long_frame = !overcap_q;
            rx_d.garbage          = !header_valid;
          end else begin
            rx_d.fault.crc = !overcap_q && !crc_match;
          end
        end
        default: begin
          state_d = StateHunt;
        end
      endcase
      rx_d.fault.overcap = rx_d.done && overcap_q;

      // Start a frame
      if (header_valid) begin
        rx_d.hdr       = 1'b1;
        rx_d.event_num = word_data_q[39:24];
        rx_d.count     = header_count;
        if (!rx_d.done) begin
          rx_d.fault.overcap = header_overcap;
        end
        crc_load     = 1'b1;
        crc_d        = crc_next;
        index_d      = '0;
        last_index_d = header_count - 1'b1;
        overcap_d    = header_overcap;
        state_d      = (header_count == '0) ? StateTrailer : StateObject;
      end
    end else if (state_q != StateHunt) begin
      // Close a frame that went quiet for too long
      if (gap_expired) begin
        rx_d.done          = 1'b1;
        rx_d.fault.timeout = !overcap_q;
        rx_d.fault.overcap = overcap_q;
        state_d            = StateHunt;
        gap_d              = '0;
      end else begin
        gap_d = gap_q + 1'b1;
      end
    end

    // Ignore everything on a disabled link
    if (!enable_i) begin
      state_d = StateHunt;
      gap_d   = '0;
      rx_d    = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StateHunt;
      index_q      <= '0;
      last_index_q <= '0;
      overcap_q    <= 1'b0;
      gap_q        <= '0;
      crc_q        <= CrcInit;
      rx_q         <= '0;
    end else begin
      state_q      <= state_d;
      index_q      <= index_d;
      last_index_q <= last_index_d;
      overcap_q    <= overcap_d;
      gap_q        <= gap_d;
      crc_q        <= crc_d;
      rx_q         <= rx_d;
    end
  end

  assign rx_o = rx_q;

  // Checks
`ifndef SYNTHESIS
  a_object_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_o.obj |-> !(rx_o.hdr || rx_o.done || rx_o.garbage));

  a_header_not_garbage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_o.hdr |-> !rx_o.garbage);

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_o.done |-> $onehot0(rx_o.fault));

  a_receiver_faults_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rx_o.fault.incomplete || rx_o.fault.silent || rx_o.fault.rejected));

  a_fault_with_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rx_o.done && !rx_o.hdr |-> rx_o.fault == '0);

  a_overcap_at_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_o.hdr && !rx_o.done |-> rx_o.fault.overcap == (rx_o.count > CountW'(LinkCap)));

  a_object_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateObject |-> index_q <= last_index_q);

  a_quiet_when_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |=> rx_o == '0);
`endif

endmodule

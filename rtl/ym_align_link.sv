// Aligner link buffer and frame accounting

module ym_align_link
  import ym_pkg::*;
#(
    parameter int unsigned Link = 0,
    parameter int unsigned Cap = MaxLinkCap,
    parameter type rx_t = ym_pkg::ym_rx_t,
    parameter type raw_lane_t = ym_pkg::ym_raw_lane_t,
    parameter type drop_t = ym_pkg::ym_drop_t,
    localparam int unsigned RegionW = $clog2(NumRegions),
    localparam int unsigned IndexW = $clog2(MaxLinkCap),
    localparam int unsigned StatusW = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input rx_t  rx_i,

    // Slot of the word on rx_i, and of the word after it
    input logic               window_i,
    input logic               clear_i,
    input logic [RegionW-1:0] region_i,
    input logic               clear_next_i,
    input logic [RegionW-1:0] region_next_i,

    // Read-out: word read, then the cut of the region one cycle later, with the carry added
    input  logic                    read_i,
    input  logic      [ IndexW-1:0] read_index_i,
    input  logic      [RegionW-1:0] read_region_i,
    output logic                    peek_accepted_o,
    output logic      [ EventW-1:0] peek_event_o,
    input  logic                    cut_i,
    input  logic      [RegionW-1:0] cut_region_i,
    input  logic      [ CountW-1:0] carry_i,
    output logic                    cut_done_o,
    output ym_fault_t               cut_fault_o,
    output logic      [ CountW-1:0] cut_objects_o,
    output logic      [StatusW-1:0] cut_received_o,
    output logic      [StatusW-1:0] cut_pending_o,
    input  logic                    lane_used_i,
    output raw_lane_t               lane_o,

    // Drop reports: frame events, then garbage and read-out
    input  drop_t       report_i,
    output drop_t [1:0] drop_o
);

  localparam int unsigned Depth = NumRegions * Cap;
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [2:0] LinkNum = 3'(Link);

  typedef enum logic [1:0] {
    FrameAccepted,
    FrameDuplicate,
    FrameWindow
  } frame_e;

  typedef struct packed {
    logic              accepted;
    logic [EventW-1:0] event_num;
    logic [CountW-1:0] received;
    logic              done;
    ym_fault_t         fault;
  } region_t;

  typedef struct packed {
    logic               active;
    frame_e             kind;
    logic [RegionW-1:0] region;
    logic               late;
    logic               overcap;
    logic [CountW-1:0]  objects;
  } frame_t;

  region_t   [NumRegions-1:0] region_q;
  region_t   [NumRegions-1:0] region_d;
  frame_t                     frame_q;
  frame_t                     frame_d;
  logic      [   StatusW-1:0] pending_q;
  logic      [   StatusW-1:0] pending_d;
  drop_t                      frame_drop_d;
  logic                       garbage_held_q;
  logic                       garbage_held_d;
  drop_t                      side_drop_d;
  drop_t     [           1:0] drop_q;

  logic                       in_frame;
  logic                       own_word;
  logic                       new_overcap;
  logic                       cut_own_d;
  logic                       cut_own_q;
  logic                       cut_own;
  logic                       cut_inc_frame;
  logic                       cut_inc_any;
  logic                       cut_inc_pending;
  logic      [   StatusW+1:0] received_sum;
  logic      [   StatusW+1:0] received_sum_inc;
  logic      [   StatusW+1:0] pending_sum;
  logic      [   StatusW+1:0] pending_sum_inc;

  logic                       write;
  logic      [     AddrW-1:0] write_addr;
  logic                       read;
  logic      [     AddrW-1:0] read_addr;
  logic      [     WordW-1:0] read_data;
  logic                       forward_q;
  logic      [     WordW-1:0] forward_data_q;
  logic                       lane_read_q;
  logic      [    IndexW-1:0] lane_index_q;
  logic      [   RegionW-1:0] lane_region_q;
  logic                       lane_valid;
  raw_lane_t                  lane_q;

  // Map an object to its buffer word
  function automatic logic [AddrW-1:0] buffer_addr(input logic [RegionW-1:0] region,
                                                   input logic [CountW-1:0] index);
    return AddrW'(region * Cap + index);
  endfunction

  function automatic logic [StatusW-1:0] saturating_inc(input logic [StatusW-1:0] value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  // Clamp a sum at the status maximum
  function automatic logic [StatusW-1:0] clamp(input logic [StatusW+1:0] value);
    return (value[StatusW+1:StatusW] != '0) ? '1 : value[StatusW-1:0];
  endfunction

  assign in_frame = frame_q.active;
  assign own_word = in_frame && frame_q.kind == FrameAccepted && !frame_q.late &&
      !(clear_i && frame_q.region == region_i);
  assign new_overcap = rx_i.count > CountW'(Cap);

  // Track frames, fill regions and count dropped words
  always_comb begin
    region_d     = region_q;
    frame_d      = frame_q;
    pending_d    = pending_q;
    frame_drop_d = '0;
    write        = 1'b0;

    // Open the window of a region
    if (clear_i) begin
      region_d[region_i] = '0;
      if (frame_q.kind == FrameAccepted && frame_q.region == region_i) begin
        frame_d.late = 1'b1;
      end
    end

    // Close the frame in progress
    if (rx_i.done && in_frame) begin
      frame_d.active = 1'b0;
      if (own_word) begin
        region_d[frame_q.region].done  = 1'b1;
        region_d[frame_q.region].fault = region_q[frame_q.region].fault | rx_i.fault;
      end
      if (frame_q.kind == FrameAccepted && (rx_i.fault.overcap || (!frame_q.late &&
                                                                    rx_i.fault != '0))) begin
        frame_drop_d.valid = frame_q.objects != '0;
        if (rx_i.fault.overcap) begin
          frame_drop_d.reason = ReasonOvercap;
        end else if (rx_i.fault.timeout) begin
          frame_drop_d.reason = ReasonTimeout;
        end else if (rx_i.fault.long_frame) begin
          frame_drop_d.reason = ReasonLong;
        end else if (rx_i.fault.short_frame) begin
          frame_drop_d.reason = ReasonShort;
        end else begin
          frame_drop_d.reason = ReasonCrc;
        end
        frame_drop_d.count = frame_q.objects;
      end
    end

    // Accept the first header of a link in a window
    if (rx_i.hdr) begin
      frame_d.active  = 1'b1;
      frame_d.region  = region_i;
      frame_d.late    = 1'b0;
      frame_d.overcap = new_overcap;
      frame_d.objects = '0;
      if (window_i && !region_d[region_i].accepted) begin
        frame_d.kind                     = FrameAccepted;
        region_d[region_i].accepted      = 1'b1;
        region_d[region_i].event_num     = rx_i.event_num;
        region_d[region_i].received      = '0;
        region_d[region_i].done          = 1'b0;
        region_d[region_i].fault         = '0;
        region_d[region_i].fault.overcap = new_overcap;
      end else begin
        frame_d.kind = window_i ? FrameDuplicate : FrameWindow;
      end
    end

    // Store an object or drop it on arrival
    if (rx_i.obj && in_frame) begin
      frame_d.objects = (frame_q.objects == '1) ? frame_q.objects : frame_q.objects + 1'b1;
      if (own_word) begin
        region_d[frame_q.region].received = saturating_inc(region_q[frame_q.region].received);
        write = !frame_q.overcap && !(cut_i && frame_q.region == cut_region_i);
      end else begin
        pending_d = saturating_inc(pending_q);
        if (!(frame_q.kind == FrameAccepted && frame_q.overcap)) begin
          frame_drop_d.valid = 1'b1;
          frame_drop_d.count = CountW'(1);
          unique case (frame_q.kind)
            FrameDuplicate: frame_drop_d.reason = ReasonDuplicate;
            FrameWindow: frame_drop_d.reason = ReasonWindow;
            default: frame_drop_d.reason = ReasonIncomplete;
          endcase
        end
      end
    end

    // Hand the counts to the read-out and mark a frame that outlasts it
    if (cut_i) begin
      pending_d = '0;
      if (frame_d.active && frame_d.kind == FrameAccepted && frame_d.region == cut_region_i) begin
        frame_d.late = 1'b1;
      end
    end

    // Abandon the frame of a disabled link. The count owed to the next cut stays, so the objects
    // received before the disable still reach a read-out.
    if (!enable_i) begin
      frame_d = '0;
    end

    frame_drop_d.link = LinkNum;
    if (!frame_drop_d.valid) begin
      frame_drop_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q  <= '0;
      frame_q   <= '0;
      pending_q <= '0;
    end else begin
      region_q  <= region_d;
      frame_q   <= frame_d;
      pending_q <= pending_d;
    end
  end

  // Region state at the read-out start
  assign peek_accepted_o = region_q[read_region_i].accepted;
  assign peek_event_o = region_q[read_region_i].event_num;

  // Register a cycle ahead whether the frame at the cut is the cut region's own, taking the region
  // clear of the cut cycle from the slot fields one stage earlier. Decided in the cut cycle, the
  // slot compare sat in front of the whole vote and missed the clock.
  assign cut_own_d = frame_d.active && frame_d.kind == FrameAccepted && !frame_d.late &&
      frame_d.region == read_region_i && !(clear_next_i && region_next_i == read_region_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_own_q <= 1'b0;
    end else begin
      cut_own_q <= cut_own_d;
    end
  end

  // Region state at the cut, including the word that arrives with it
  assign cut_own = cut_own_q;
  assign cut_inc_frame = cut_own && rx_i.obj;
  assign cut_inc_any = rx_i.obj && in_frame && (cut_own || !own_word);
  assign cut_done_o = region_q[cut_region_i].done || (cut_own && rx_i.done);
  assign cut_fault_o = region_q[cut_region_i].fault | ((cut_own && rx_i.done) ? rx_i.fault : '0);
  assign cut_objects_o = cut_inc_frame ? saturating_inc(
      region_q[cut_region_i].received
  ) : region_q[cut_region_i].received;

  // Add the carry to both counts for either value of the word at the cut. That word is known only
  // late in the cycle, so it selects a sum here instead of rippling through two saturating adds.
  assign cut_inc_pending = cut_inc_any && !cut_inc_frame;
  assign received_sum = (StatusW + 2)'(region_q[cut_region_i].received) +
      (StatusW + 2)'(pending_q) + (StatusW + 2)'(carry_i);
  assign received_sum_inc = (StatusW + 2)'(region_q[cut_region_i].received) +
      (StatusW + 2)'(pending_q) + (StatusW + 2)'(carry_i) + 1'b1;
  assign pending_sum = (StatusW + 2)'(pending_q) + (StatusW + 2)'(carry_i);
  assign pending_sum_inc = (StatusW + 2)'(pending_q) + (StatusW + 2)'(carry_i) + 1'b1;
  assign cut_received_o = cut_inc_any ? clamp(received_sum_inc) : clamp(received_sum);
  assign cut_pending_o = cut_inc_pending ? clamp(pending_sum_inc) : clamp(pending_sum);

  // Buffer
  assign write_addr = buffer_addr(frame_q.region, rx_i.obj_index);
  if (Cap >= MaxLinkCap) begin : g_read_all
    assign read = read_i;
  end else begin : g_read_part
    assign read = read_i && read_index_i < IndexW'(Cap);
  end
  assign read_addr = buffer_addr(read_region_i, CountW'(read_index_i));

  ym_ram_1r1w #(
      .data_t(logic [WordW-1:0]),
      .Depth (Depth)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(write_addr),
      .wdata_i(rx_i.obj_data),
      .re_i   (read),
      .raddr_i(read_addr),
      .rdata_o(read_data)
  );

  // Forward the last object of a frame that completes just before the read-out, because it is
  // written in the first read cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= write && read && write_addr == read_addr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      forward_data_q <= rx_i.obj_data;
    end
  end

  // Drive the lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_read_q   <= 1'b0;
      lane_index_q  <= '0;
      lane_region_q <= '0;
      lane_q        <= '0;
    end else begin
      lane_read_q   <= read_i;
      lane_index_q  <= read_index_i;
      lane_region_q <= read_region_i;
      lane_q.valid  <= lane_valid;
      lane_q.index  <= lane_valid ? lane_index_q : '0;
      lane_q.data   <= !lane_valid ? '0 : forward_q ? forward_data_q : read_data;
    end
  end

  assign lane_valid = lane_read_q && CountW'(lane_index_q) < region_q[lane_region_q].received;
  assign lane_o = lane_used_i ? lane_q : '0;

  // Report drops, holding a garbage word back for a cycle behind a read-out report
  always_comb begin
    side_drop_d    = report_i;
    garbage_held_d = 1'b0;
    if (report_i.valid) begin
      garbage_held_d = rx_i.garbage;
    end else if (rx_i.garbage || garbage_held_q) begin
      side_drop_d.valid  = 1'b1;
      side_drop_d.reason = ReasonGarbage;
      side_drop_d.count  = CountW'(rx_i.garbage) + CountW'(garbage_held_q);
    end
    side_drop_d.link = LinkNum;
    if (!side_drop_d.valid) begin
      side_drop_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      garbage_held_q <= 1'b0;
      drop_q         <= '0;
    end else begin
      garbage_held_q <= garbage_held_d;
      drop_q         <= {side_drop_d, frame_drop_d};
    end
  end

  assign drop_o = drop_q;

  // Checks
`ifndef SYNTHESIS
  a_one_accepted_per_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_i.hdr && window_i && frame_d.kind == FrameAccepted |-> !region_q[region_i].accepted ||
      clear_i);

  a_no_write_under_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i && read_index_i != '0 |-> !(write && frame_q.region == read_region_i));

  a_words_inside_frames :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rx_i.obj || rx_i.done) |-> in_frame);

  a_stored_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> rx_i.obj_index < CountW'(Cap));

  a_garbage_not_held_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) garbage_held_q |-> !report_i.valid);

  a_cut_own_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_i |-> cut_own == (own_word && frame_q.region == cut_region_i));

  a_lane_in_read_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_o.valid |-> $past(lane_read_q));
`endif

endmodule

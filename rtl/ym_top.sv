// yurt-met sector top level

module ym_top
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg = YmCfgFull
) (
    input logic clk,
    input logic rst_ni,
    input logic slot_sync_i,

    // Input links
    input  logic [NumLinks-1:0][WordW-1:0] link_tdata_i,
    input  logic [NumLinks-1:0]            link_tvalid_i,
    output logic [NumLinks-1:0]            link_tready_o,
    input  logic [NumLinks-1:0]            link_tlast_i,
    input  logic [NumLinks-1:0]            link_tuser_i,

    // Cascade
    input  ym_cascade_t cascade_i,
    output ym_cascade_t cascade_o,

    // Configuration
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // Records
    output logic [RecordW-1:0] rec_tdata_o,
    output logic               rec_tvalid_o,
    input  logic               rec_tready_i,
    output logic               rec_tlast_o,

    // Top-N records
    output logic [TopnW-1:0] topn_tdata_o,
    output logic             topn_tvalid_o,
    input  logic             topn_tready_i,
    output logic             topn_tlast_o,

    output logic irq_o
);

  logic rst_n;

  ym_sched_t sched;
  ym_static_t static_cfg;
  ym_bank_t [1:0] bank;
  logic bank_active;
  logic switch_pending;
  logic [EventW-1:0] switch_event;
  logic switch_take;
  logic late_commit;
  logic pipe_clear;
  logic met_due;
  logic jet_due;
  ym_carry_t clear_carry;
  ym_watch_t watch;
  logic release_full;
  logic release_topn;
  logic sync_error;
  logic locked;

  ym_rx_t [NumLinks-1:0] rx;
  ym_drop_t [NumDropPorts-1:0] drop;

  ym_raw_lane_t [NumLinks-1:0] raw_lane;
  logic align_token_valid;
  ym_token_t align_token;

  ym_obj_lane_t [4:0] obj_lane;
  logic unpack_token_valid;
  ym_token_t unpack_token;

  logic load_start;
  ym_obj_lane_t [1:0] clu_load;
  ym_obj_lane_t mu_load;
  ym_obj_lane_t trk;
  logic trk_first;
  logic store_token_valid;
  ym_token_t store_token;

  ym_trk_res_t trk_res;
  logic [Cfg.clu_cap-1:0][Dr2W-1:0] trk_dr2;
  logic trk_res_first;
  logic neutral_valid;
  ym_neutral_t [Cfg.clu_cap-1:0] neutral;
  ym_muon_t [Cfg.mu_cap-1:0] muon;
  logic link_token_valid;
  ym_token_t link_token;

  logic wtab_req;
  logic wtab_write;
  logic wtab_bank;
  logic [7:0] wtab_addr;
  ym_wtab_word_t wtab_wdata;
  ym_wtab_word_t wtab_rdata;

  logic jtab_req;
  logic jtab_write;
  logic jtab_bank;
  logic [JetCalAddrW-1:0] jtab_addr;
  ym_jtab_word_t jtab_wdata;
  ym_jtab_word_t jtab_rdata;

  ym_cand_beat_t weight_beat;
  logic weight_token_valid;
  ym_token_t weight_token;

  ym_cand_beat_t cand_beat;
  logic cand_token_valid;
  ym_token_t cand_token;

  ym_merge_t merge;
  logic cascade_discard;
  ym_met_t met;
  ym_jets_t jets;

  logic out_busy;
  logic record_cut;
  logic record_drop;
  logic topn_busy;
  logic topn_cut;
  logic topn_drop;

  // Reset release
  ym_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Links
  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    localparam int unsigned LinkCap = (l == LinkMu) ? Cfg.mu_link_cap :
                                      (l == LinkVtx) ? VtxLinkCap :
                                      (l >= LinkClu0) ? Cfg.clu_link_cap : Cfg.trk_link_cap;
    ym_link_rx #(
        .LinkCap(LinkCap),
        .rx_t(ym_rx_t)
    ) u_link_rx (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .enable_i (static_cfg.link_enable[l]),
        .link_id_i(static_cfg.link_id[l]),
        .timeout_i(static_cfg.timeout),
        .tdata_i  (link_tdata_i[l]),
        .tvalid_i (link_tvalid_i[l]),
        .tready_o (link_tready_o[l]),
        .tlast_i  (link_tlast_i[l]),
        .tuser_i  (link_tuser_i[l]),
        .rx_o     (rx[l])
    );
  end

  ym_event_align #(
      .Cfg(Cfg),
      .rx_t(ym_rx_t),
      .raw_lane_t(ym_raw_lane_t),
      .token_t(ym_token_t),
      .drop_t(ym_drop_t)
  ) u_event_align (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sched_i         (sched),
      .static_i        (static_cfg),
      .rx_i            (rx),
      .pipe_clear_i    (pipe_clear),
      .clear_carry_i   (clear_carry),
      .bank_active_i   (bank_active),
      .switch_pending_i(switch_pending),
      .switch_event_i  (switch_event),
      .switch_take_o   (switch_take),
      .late_commit_o   (late_commit),
      .lane_o          (raw_lane),
      .token_valid_o   (align_token_valid),
      .token_o         (align_token),
      .locked_o        (locked),
      .drop_o          (drop[NumAlignDrops-1:0])
  );

  ym_unpack #(
      .raw_lane_t(ym_raw_lane_t),
      .token_t(ym_token_t),
      .obj_lane_t(ym_obj_lane_t),
      .drop_t(ym_drop_t)
  ) u_unpack (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pipe_clear_i (pipe_clear),
      .static_i     (static_cfg),
      .bank_i       (bank),
      .lane_i       (raw_lane),
      .token_valid_i(align_token_valid),
      .token_i      (align_token),
      .obj_o        (obj_lane),
      .token_valid_o(unpack_token_valid),
      .token_o      (unpack_token),
      .drop_o       (drop[NumAlignDrops+:NumUnpackDrops])
  );

  ym_obj_store #(
      .Cfg(Cfg),
      .obj_lane_t(ym_obj_lane_t),
      .token_t(ym_token_t),
      .drop_t(ym_drop_t)
  ) u_obj_store (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pipe_clear_i (pipe_clear),
      .obj_i        (obj_lane),
      .token_valid_i(unpack_token_valid),
      .token_i      (unpack_token),
      .load_start_o (load_start),
      .clu_load_o   (clu_load),
      .mu_load_o    (mu_load),
      .trk_o        (trk),
      .trk_first_o  (trk_first),
      .token_valid_o(store_token_valid),
      .token_o      (store_token),
      .drop_o       (drop[NumAlignDrops+NumUnpackDrops+:NumStoreDrops])
  );

  ym_pf_link #(
      .Cfg(Cfg),
      .obj_lane_t(ym_obj_lane_t),
      .token_t(ym_token_t),
      .trk_res_t(ym_trk_res_t),
      .neutral_t(ym_neutral_t),
      .muon_t(ym_muon_t)
  ) u_pf_link (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pipe_clear_i   (pipe_clear),
      .bank_i         (bank),
      .load_start_i   (load_start),
      .clu_load_i     (clu_load),
      .mu_load_i      (mu_load),
      .trk_i          (trk),
      .trk_first_i    (trk_first),
      .token_valid_i  (store_token_valid),
      .token_i        (store_token),
      .res_o          (trk_res),
      .dr2_o          (trk_dr2),
      .res_first_o    (trk_res_first),
      .neutral_valid_o(neutral_valid),
      .neutral_o      (neutral),
      .muon_o         (muon),
      .token_valid_o  (link_token_valid),
      .token_o        (link_token)
  );

  ym_pu_weight #(
      .Cfg(Cfg),
      .trk_res_t(ym_trk_res_t),
      .neutral_t(ym_neutral_t),
      .muon_t(ym_muon_t),
      .token_t(ym_token_t),
      .cand_beat_t(ym_cand_beat_t)
  ) u_pu_weight (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .pipe_clear_i   (pipe_clear),
      .bank_i         (bank),
      .wtab_req_i     (wtab_req),
      .wtab_write_i   (wtab_write),
      .wtab_bank_i    (wtab_bank),
      .wtab_addr_i    (wtab_addr),
      .wtab_wdata_i   (wtab_wdata),
      .wtab_rdata_o   (wtab_rdata),
      .res_i          (trk_res),
      .dr2_i          (trk_dr2),
      .res_first_i    (trk_res_first),
      .neutral_valid_i(neutral_valid),
      .neutral_i      (neutral),
      .muon_i         (muon),
      .token_valid_i  (link_token_valid),
      .token_i        (link_token),
      .beat_o         (weight_beat),
      .token_valid_o  (weight_token_valid),
      .token_o        (weight_token)
  );

  ym_cordic_xy #(
      .cand_beat_t(ym_cand_beat_t),
      .cand_t(ym_cand_t),
      .token_t(ym_token_t)
  ) u_cordic_xy (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pipe_clear_i (pipe_clear),
      .beat_i       (weight_beat),
      .token_valid_i(weight_token_valid),
      .token_i      (weight_token),
      .beat_o       (cand_beat),
      .token_valid_o(cand_token_valid),
      .token_o      (cand_token)
  );

  ym_sum_tree #(
      .cand_beat_t(ym_cand_beat_t),
      .token_t(ym_token_t),
      .cascade_t(ym_cascade_t),
      .merge_t(ym_merge_t),
      .jets_t(ym_jets_t)
  ) u_sum_tree (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pipe_clear_i (pipe_clear),
      .static_i     (static_cfg),
      .beat_i       (cand_beat),
      .token_valid_i(cand_token_valid),
      .token_i      (cand_token),
      .jets_i       (jets),
      .cascade_i    (cascade_i),
      .cascade_o    (cascade_o),
      .merge_o      (merge),
      .discard_o    (cascade_discard)
  );

  ym_met_mag #(
      .merge_t(ym_merge_t),
      .met_t  (ym_met_t)
  ) u_met_mag (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .pipe_clear_i(pipe_clear),
      .merge_i     (merge),
      .met_o       (met)
  );

  ym_jet_cluster #(
      .Cfg(Cfg),
      .cand_beat_t(ym_cand_beat_t),
      .token_t(ym_token_t),
      .jets_t(ym_jets_t)
  ) u_jet_cluster (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .pipe_clear_i        (pipe_clear),
      .bank_i              (bank),
      .jtab_req_i          (jtab_req),
      .jtab_write_i        (jtab_write),
      .jtab_bank_i         (jtab_bank),
      .jtab_addr_i         (jtab_addr),
      .jtab_wdata_i        (jtab_wdata),
      .jtab_rdata_o        (jtab_rdata),
      .weight_beat_i       (weight_beat),
      .weight_token_valid_i(weight_token_valid),
      .weight_token_i      (weight_token),
      .cand_beat_i         (cand_beat),
      .cand_token_valid_i  (cand_token_valid),
      .cand_token_i        (cand_token),
      .jets_o              (jets)
  );

  ym_out_pack #(
      .cand_beat_t(ym_cand_beat_t),
      .token_t(ym_token_t),
      .met_t(ym_met_t),
      .jets_t(ym_jets_t)
  ) u_out_pack (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .pipe_clear_i  (pipe_clear),
      .sched_i       (sched),
      .static_i      (static_cfg),
      .beat_i        (cand_beat),
      .token_valid_i (cand_token_valid),
      .token_i       (cand_token),
      .met_i         (met),
      .met_due_i     (met_due),
      .jets_i        (jets),
      .jet_due_i     (jet_due),
      .sync_error_i  (sync_error),
      .tdata_o       (rec_tdata_o),
      .tvalid_o      (rec_tvalid_o),
      .tready_i      (rec_tready_i),
      .tlast_o       (rec_tlast_o),
      .busy_o        (out_busy),
      .record_cut_o  (record_cut),
      .record_drop_o (record_drop),
      .release_full_o(release_full)
  );

  ym_topn #(
      .Cfg(Cfg),
      .cand_beat_t(ym_cand_beat_t),
      .token_t(ym_token_t)
  ) u_topn (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .pipe_clear_i      (pipe_clear),
      .sched_i           (sched),
      .cand_beat_i       (cand_beat),
      .cand_token_valid_i(cand_token_valid),
      .cand_token_i      (cand_token),
      .tdata_o           (topn_tdata_o),
      .tvalid_o          (topn_tvalid_o),
      .tready_i          (topn_tready_i),
      .tlast_o           (topn_tlast_o),
      .release_token_o   (release_topn),
      .cut_o             (topn_cut),
      .drop_o            (topn_drop),
      .busy_o            (topn_busy)
  );

  // Tokens for the watchdog
  assign watch = '{
          align: align_token_valid,
          unpack: unpack_token_valid,
          store: store_token_valid,
          link: link_token_valid,
          weight: weight_token_valid,
          cand: cand_token_valid,
          jet: jets.valid,
          met: met.valid,
          release_full: release_full,
          release_topn: release_topn
      };

  ym_ctrl #(
      .merge_t(ym_merge_t),
      .token_t(ym_token_t)
  ) u_ctrl (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .slot_sync_i      (slot_sync_i),
      .paddr_i          (paddr_i),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_o),
      .pslverr_o        (pslverr_o),
      .sched_o          (sched),
      .static_o         (static_cfg),
      .bank_o           (bank),
      .bank_active_o    (bank_active),
      .switch_pending_o (switch_pending),
      .switch_event_o   (switch_event),
      .switch_take_i    (switch_take),
      .late_commit_i    (late_commit),
      .wtab_req_o       (wtab_req),
      .wtab_write_o     (wtab_write),
      .wtab_bank_o      (wtab_bank),
      .wtab_addr_o      (wtab_addr),
      .wtab_wdata_o     (wtab_wdata),
      .wtab_rdata_i     (wtab_rdata),
      .jtab_req_o       (jtab_req),
      .jtab_write_o     (jtab_write),
      .jtab_bank_o      (jtab_bank),
      .jtab_addr_o      (jtab_addr),
      .jtab_wdata_o     (jtab_wdata),
      .jtab_rdata_i     (jtab_rdata),
      .drop_i           (drop),
      .locked_i         (locked),
      .out_busy_i       (out_busy),
      .record_cut_i     (record_cut),
      .record_drop_i    (record_drop),
      .topn_busy_i      (topn_busy),
      .topn_cut_i       (topn_cut),
      .topn_drop_i      (topn_drop),
      .cascade_discard_i(cascade_discard),
      .merge_i          (merge),
      .sync_error_o     (sync_error),
      .watch_i          (watch),
      .align_token_i    (align_token),
      .pipe_clear_o     (pipe_clear),
      .met_due_o        (met_due),
      .jet_due_o        (jet_due),
      .clear_carry_o    (clear_carry),
      .irq_o            (irq_o)
  );

endmodule

// Seeded-cone jet unit test

module tb_ym_jet_cluster;

  import ym_pkg::*;

  localparam int unsigned NumConfigs = 2;
  localparam int unsigned CandDelay = OffCandOut - OffCandIn;
  localparam int unsigned JetsDelay = OffJets - OffCandIn;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned IdleTail = 200;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned Progress = 100;
  localparam int unsigned RandomW = 256;
  localparam int unsigned CheckDelay = 2;
  localparam int unsigned TableWordW = $bits(ym_jtab_word_t);
  localparam string ConfigName[NumConfigs] = '{"full", "reduced"};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Units under test, the full and the reduced configuration on the same inputs
  logic pipe_clear;
  ym_bank_t [1:0] bank;
  ym_cand_beat_t weight_beat;
  logic weight_token_valid;
  ym_token_t weight_token;
  ym_cand_beat_t cand_beat;
  logic cand_token_valid;
  ym_token_t cand_token;
  logic jtab_req;
  logic jtab_write;
  logic jtab_bank;
  logic [JetCalAddrW-1:0] jtab_addr;
  ym_jtab_word_t jtab_wdata;
  ym_jtab_word_t jtab_rdata[NumConfigs];
  ym_jets_t jets[NumConfigs];

  ym_jet_cluster #(
      .Cfg(YmCfgFull)
  ) u_full (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .pipe_clear_i        (pipe_clear),
      .bank_i              (bank),
      .jtab_req_i          (jtab_req),
      .jtab_write_i        (jtab_write),
      .jtab_bank_i         (jtab_bank),
      .jtab_addr_i         (jtab_addr),
      .jtab_wdata_i        (jtab_wdata),
      .jtab_rdata_o        (jtab_rdata[0]),
      .weight_beat_i       (weight_beat),
      .weight_token_valid_i(weight_token_valid),
      .weight_token_i      (weight_token),
      .cand_beat_i         (cand_beat),
      .cand_token_valid_i  (cand_token_valid),
      .cand_token_i        (cand_token),
      .jets_o              (jets[0])
  );

  ym_jet_cluster #(
      .Cfg(YmCfgReduced)
  ) u_reduced (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .pipe_clear_i        (pipe_clear),
      .bank_i              (bank),
      .jtab_req_i          (jtab_req),
      .jtab_write_i        (jtab_write),
      .jtab_bank_i         (jtab_bank),
      .jtab_addr_i         (jtab_addr),
      .jtab_wdata_i        (jtab_wdata),
      .jtab_rdata_o        (jtab_rdata[1]),
      .weight_beat_i       (weight_beat),
      .weight_token_valid_i(weight_token_valid),
      .weight_token_i      (weight_token),
      .cand_beat_i         (cand_beat),
      .cand_token_valid_i  (cand_token_valid),
      .cand_token_i        (cand_token),
      .jets_o              (jets[1])
  );

  // Isolation seeds of both units against the reference
  iso_seed_check #(
      .Cfg(YmCfgFull)
  ) u_full_seeds (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .pipe_clear_i        (pipe_clear),
      .bank_i              (bank),
      .weight_beat_i       (weight_beat),
      .weight_token_valid_i(weight_token_valid),
      .weight_token_i      (weight_token),
      .jets_i              (jets[0])
  );

  iso_seed_check #(
      .Cfg(YmCfgReduced)
  ) u_reduced_seeds (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .pipe_clear_i        (pipe_clear),
      .bank_i              (bank),
      .weight_beat_i       (weight_beat),
      .weight_token_valid_i(weight_token_valid),
      .weight_token_i      (weight_token),
      .jets_i              (jets[1])
  );

  // Isolation settings of an event, driven in its token cycle only
  typedef struct packed {
    logic [PtW-1:0]     e_pt;
    logic [PtW-1:0]     g_pt;
    logic [PtW-1:0]     tau_pt;
    logic [JetDr2W-1:0] eg_cone;
    logic [JetDr2W-1:0] eg_inner;
    logic [JetDr2W-1:0] tau_cone;
    logic [JetDr2W-1:0] tau_inner;
  } iso_settings_t;

  typedef struct packed {
    logic [JetDr2W-1:0]    signal_dr2;
    logic [PtW-1:0]        pi0_pt;
    logic [TauIsoRelW-1:0] iso_rel;
  } tau_settings_t;

  typedef struct packed {
    logic                    enable;
    logic [JetCalShiftW-1:0] shift;
  } cal_settings_t;

  // Table port access of one cycle, with the word written or the word a read must return
  typedef struct packed {
    logic                   write;
    logic                   bank;
    logic [JetCalAddrW-1:0] addr;
    ym_jtab_word_t          word;
  } port_op_t;

  // Cases
  int unsigned event_start[$];
  string event_kind[$];
  ym_token_t event_token[$];
  logic [PtW-1:0] event_seed[$];
  logic [JetDr2W-1:0] event_cone[$];
  logic [JetExactPtW-1:0] event_ht_pt[$];
  logic [AngleW-2:0] event_ht_eta[$];
  iso_settings_t event_iso[$];
  tau_settings_t event_tau[$];
  cal_settings_t event_cal[$];
  bit event_lost[$];
  bit event_orphan[$];
  int unsigned event_cut[$];
  ym_cand_beat_t weight_beats[$];
  ym_cand_beat_t cand_beats[$];
  ym_jets_t expected[NumConfigs][$];
  bit clear_at[int unsigned];
  bit reset_at[int unsigned];
  int unsigned release_at[$];
  port_op_t port_at[int unsigned];
  int unsigned first_port_cycle;

  // Schedule by cycle
  int unsigned weight_event[int unsigned];
  int unsigned cand_event[int unsigned];
  int unsigned due_event[int unsigned];
  int unsigned lost_event[int unsigned];

  int unsigned errors = 0;
  int unsigned checked[NumConfigs];
  int unsigned port_reads = 0;
  int unsigned lookups[NumConfigs];
  int unsigned unwritten_checked = 0;

  function automatic logic [RandomW-1:0] random_bits();
    logic [RandomW-1:0] bits;
    for (int unsigned i = 0; i < RandomW / 32; i++) bits[i*32+:32] = $urandom;
    return bits;
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("tb_ym_jet_cluster: %s", message);
    if (errors >= MaxErrors) $fatal(1, "tb_ym_jet_cluster: too many errors");
  endfunction

  function automatic int read_int(input int fd, input string what);
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "tb_ym_jet_cluster: cannot read %s", what);
    return value;
  endfunction

  function automatic void read_tag(input int fd, input string expected_tag);
    string tag;
    if ($fscanf(fd, "%s", tag) != 1 || tag != expected_tag) begin
      $fatal(1, "tb_ym_jet_cluster: expected a %s line, found '%s'", expected_tag, tag);
    end
  endfunction

  // Read one candidate into both streams: px and py only after the rotation
  task automatic read_cand(input int fd, output ym_cand_t weighted, output ym_cand_t rotated);
    logic [CandW-1:0] noise;
    if ($fscanf(fd, "%h", noise) != 1) $fatal(1, "tb_ym_jet_cluster: cannot read a candidate");
    weighted          = ym_cand_t'(noise);
    weighted.reserved = '0;
    weighted.ctype    = ym_ctype_e'(read_int(fd, "ctype"));
    weighted.pt       = PtW'(read_int(fd, "pt"));
    weighted.eta      = AngleW'(read_int(fd, "eta"));
    weighted.phi      = AngleW'(read_int(fd, "phi"));
    weighted.sat      = 1'(read_int(fd, "sat"));
    weighted.em       = 1'(read_int(fd, "em"));
    weighted.vertex   = 1'(read_int(fd, "vertex"));
    weighted.px       = '0;
    weighted.py       = '0;
    rotated           = weighted;
    rotated.px        = PxW'(read_int(fd, "px"));
    rotated.py        = PxW'(read_int(fd, "py"));
  endtask

  function automatic ym_jets_t read_jets(input int fd, input string tag, input ym_token_t token);
    ym_jets_t want;
    want       = '0;
    want.valid = 1'b1;
    want.slot  = token.slot;
    for (int unsigned j = 0; j < NumJets; j++) begin
      read_tag(fd, tag);
      want.jet[j].pt      = JetPtW'(read_int(fd, "jet pt"));
      want.jet[j].eta     = AngleW'(read_int(fd, "jet eta"));
      want.jet[j].phi     = AngleW'(read_int(fd, "jet phi"));
      want.jet[j].members = JetMembersW'(read_int(fd, "members"));
      want.jet[j].sat     = 1'(read_int(fd, "jet sat"));
      want.jet[j].pt_ovf  = 1'(read_int(fd, "pt_ovf"));
      want.jet[j].factor  = JetCalFactorW'(read_int(fd, "factor"));
      want.exact[j].pt    = JetCalPtW'(read_int(fd, "exact pt"));
      want.exact[j].px    = JetCalXyW'(read_int(fd, "exact px"));
      want.exact[j].py    = JetCalXyW'(read_int(fd, "exact py"));
    end
    read_tag(fd, {tag, "H"});
    want.ht.sum = HtSumPtW'(read_int(fd, "ht sum"));
    want.ht.px  = HtSumXyW'(read_int(fd, "ht px"));
    want.ht.py  = HtSumXyW'(read_int(fd, "ht py"));
    read_tag(fd, {tag, "I"});
    for (int unsigned i = 0; i < NumIso; i++) begin
      want.iso[i].kind = ym_iso_kind_e'(read_int(fd, "iso kind"));
      want.iso[i].slot = CandSlotW'(read_int(fd, "iso slot"));
      want.iso[i].ovf  = 1'(read_int(fd, "iso ovf"));
      want.iso[i].sum  = IsoSumW'(read_int(fd, "iso sum"));
    end
    read_tag(fd, {tag, "T"});
    for (int unsigned t = 0; t < NumTaus; t++) begin
      want.tau[t].pt         = JetPtW'(read_int(fd, "tau pt"));
      want.tau[t].pt_ovf     = 1'(read_int(fd, "tau pt_ovf"));
      want.tau[t].prongs     = TauProngsW'(read_int(fd, "tau prongs"));
      want.tau[t].mode       = ym_tau_mode_e'(read_int(fd, "tau mode"));
      want.tau[t].isolated   = 1'(read_int(fd, "tau isolated"));
      want.tau[t].sat        = 1'(read_int(fd, "tau sat"));
      want.tau[t].photon_pt  = JetPtW'(read_int(fd, "tau photon pt"));
      want.tau[t].photon_ovf = 1'(read_int(fd, "tau photon_ovf"));
      want.tau[t].slot       = CandSlotW'(read_int(fd, "tau slot"));
      want.tau[t].eta        = AngleW'(read_int(fd, "tau eta"));
      want.tau[t].phi        = AngleW'(read_int(fd, "tau phi"));
      want.tau[t].iso        = IsoSumW'(read_int(fd, "tau iso"));
    end
    return want;
  endfunction

  task automatic load_cases(input string dir);
    int fd;
    int unsigned events;
    int unsigned clears;
    int unsigned resets;
    int unsigned ports;
    string tag;
    string kind;

    fd = $fopen({dir, "/events.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ym_jet_cluster: no events file in %s", dir);
    events = read_int(fd, "event count");
    clears = read_int(fd, "clear count");
    resets = read_int(fd, "reset count");
    ports  = read_int(fd, "port count");

    for (int unsigned n = 0; n < clears; n++) begin
      read_tag(fd, "C");
      clear_at[read_int(fd, "clear")] = 1'b1;
    end

    for (int unsigned n = 0; n < resets; n++) begin
      int unsigned first;
      int unsigned last;
      read_tag(fd, "R");
      first = read_int(fd, "reset start");
      last  = read_int(fd, "reset end");
      for (int unsigned c = first; c < last; c++) reset_at[c] = 1'b1;
      release_at.push_back(last);
    end

    first_port_cycle = '1;
    for (int unsigned n = 0; n < ports; n++) begin
      int unsigned cycle;
      read_tag(fd, "P");
      cycle = read_int(fd, "port cycle");
      port_at[cycle] = '{
          write: 1'(read_int(fd, "port write")),
          bank: 1'(read_int(fd, "port bank")),
          addr: JetCalAddrW'(read_int(fd, "port address")),
          word: TableWordW'(read_int(fd, "port word"))
      };
      if (cycle < first_port_cycle) first_port_cycle = cycle;
    end

    for (int unsigned e = 0; e < events; e++) begin
      ym_token_t token;
      read_tag(fd, "E");
      event_start.push_back(read_int(fd, "start"));
      token           = ym_token_t'(random_bits());
      token.slot      = SlotW'(read_int(fd, "slot"));
      token.event_num = EventW'(read_int(fd, "event"));
      token.locked    = 1'(read_int(fd, "locked"));
      token.bank      = 1'(read_int(fd, "bank"));
      event_token.push_back(token);
      event_seed.push_back(PtW'(read_int(fd, "seed")));
      event_cone.push_back(JetDr2W'(read_int(fd, "cone")));
      event_ht_pt.push_back(JetExactPtW'(read_int(fd, "ht pt")));
      event_ht_eta.push_back((AngleW - 1)'(read_int(fd, "ht eta")));
      event_iso.push_back('{e_pt: PtW'(read_int(fd, "iso e pt")),
                          g_pt: PtW'(read_int(fd, "iso g pt")),
                          tau_pt: PtW'(read_int(fd, "iso tau pt")),
                          eg_cone: JetDr2W'(read_int(fd, "iso eg cone")),
                          eg_inner: JetDr2W'(read_int(fd, "iso eg inner")),
                          tau_cone: JetDr2W'(read_int(fd, "iso tau cone")),
                          tau_inner: JetDr2W'(read_int(fd, "iso tau inner"))});
      event_tau.push_back('{signal_dr2: JetDr2W'(read_int(fd, "tau signal")),
                          pi0_pt: PtW'(read_int(fd, "tau pi0 pt")),
                          iso_rel: TauIsoRelW'(read_int(fd, "tau iso rel"))});
      event_cal.push_back('{enable: 1'(read_int(fd, "cal enable")),
                          shift: JetCalShiftW'(read_int(fd, "cal shift"))});
      event_lost.push_back(1'(read_int(fd, "lost")));
      event_orphan.push_back(1'(read_int(fd, "orphan")));
      event_cut.push_back(read_int(fd, "cut"));
      if ($fgets(kind, fd) == 0) $fatal(1, "tb_ym_jet_cluster: no kind for event %0d", e);
      event_kind.push_back(kind.substr(1, kind.len() - 2));

      for (int unsigned k = 0; k < CandBeats; k++) begin
        ym_cand_beat_t weighted;
        ym_cand_beat_t rotated;
        read_tag(fd, "B");
        weighted       = '0;
        weighted.valid = 1'b1;
        weighted.first = k == 0;
        weighted.beat  = 6'(k);
        rotated        = weighted;
        read_cand(fd, weighted.lower, rotated.lower);
        read_cand(fd, weighted.upper, rotated.upper);
        weight_beats.push_back(weighted);
        cand_beats.push_back(rotated);
      end

      expected[0].push_back(read_jets(fd, "J", token));
      expected[1].push_back(read_jets(fd, "K", token));
    end
    if ($fscanf(fd, "%s", tag) == 1) $fatal(1, "tb_ym_jet_cluster: events file too long");
    $fclose(fd);
    if (events == 0) $fatal(1, "tb_ym_jet_cluster: no events");
    $display("tb_ym_jet_cluster: %0d events, %0d clears, %0d resets, %0d table accesses read",
             events, clears, resets, ports);
  endtask

  // A beat is driven before its event's cut, and after it only as an orphan
  function automatic bit beat_driven(input int unsigned e, input int unsigned cycle);
    return !event_lost[e] || cycle <= event_cut[e] || event_orphan[e];
  endfunction

  // Lay out the streams and the expected jets by cycle
  task automatic plan_cycles(output int unsigned last_cycle);
    int unsigned lost = 0;
    last_cycle = 0;
    foreach (event_start[e]) begin
      int unsigned start;
      start = event_start[e];
      for (int unsigned k = 0; k < CandBeats; k++) begin
        if (beat_driven(e, start + k)) begin
          if (weight_event.exists(start + k)) begin
            $fatal(1, "tb_ym_jet_cluster: weight beats of events %0d and %0d meet",
                   weight_event[start+k], e);
          end
          weight_event[start+k] = e;
        end
        if (beat_driven(e, start + CandDelay + k)) begin
          if (cand_event.exists(start + CandDelay + k)) begin
            $fatal(1, "tb_ym_jet_cluster: candidate beats of events %0d and %0d meet",
                   cand_event[start+CandDelay+k], e);
          end
          cand_event[start+CandDelay+k] = e;
        end
      end
      if (event_lost[e]) begin
        lost_event[start+JetsDelay] = e;
        lost++;
      end else begin
        due_event[start+JetsDelay] = e;
      end
      if (start + JetsDelay > last_cycle) last_cycle = start + JetsDelay;
    end
    last_cycle += IdleTail;
    $display("tb_ym_jet_cluster: %0d events expected, %0d lost, %0d cycles", due_event.size(),
             lost, last_cycle);
  endtask

  function automatic string jet_text(input ym_jet_t jet, input ym_jet_cal_t exact);
    int fields[11];
    fields = '{
        int'(jet.pt),
        int'(jet.eta),
        int'(jet.phi),
        int'(jet.members),
        int'(jet.sat),
        int'(jet.pt_ovf),
        int'(jet.factor),
        int'(jet.reserved),
        int'(exact.pt),
        int'(exact.px),
        int'(exact.py)
    };
    return $sformatf(
        "pt %0d eta %0d phi %0d members %0d sat %0d ovf %0d factor %0d reserved %0h exact %0d %0d %0d",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        fields[8],
        fields[9],
        fields[10]
    );
  endfunction

  function automatic string iso_text(input ym_iso_t iso);
    int fields[5];
    fields = '{int'(iso.kind), int'(iso.slot), int'(iso.ovf), int'(iso.sum), int'(iso.reserved)};
    return $sformatf(
        "kind %0d slot %0d ovf %0d sum %0d reserved %0h",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4]
    );
  endfunction

  function automatic string tau_text(input ym_tau_t tau);
    int fields[13];
    fields = '{
        int'(tau.pt),
        int'(tau.pt_ovf),
        int'(tau.prongs),
        int'(tau.mode),
        int'(tau.isolated),
        int'(tau.sat),
        int'(tau.photon_pt),
        int'(tau.photon_ovf),
        int'(tau.slot),
        int'(tau.eta),
        int'(tau.phi),
        int'(tau.iso),
        int'(tau.reserved != '0)
    };
    return $sformatf(
        "pt %0d ovf %0d prongs %0d mode %0d isolated %0d sat %0d photon %0d ovf %0d slot %0d eta %0d phi %0d iso %0d reserved %0d",
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        fields[8],
        fields[9],
        fields[10],
        fields[11],
        fields[12]
    );
  endfunction

  function automatic string ht_text(input ym_ht_sums_t ht);
    int fields[3];
    fields = '{int'(ht.sum), int'(ht.px), int'(ht.py)};
    return $sformatf("sum %0d px %0d py %0d", fields[0], fields[1], fields[2]);
  endfunction

  function automatic void compare(input int unsigned unit, input int unsigned e,
                                  input int unsigned cycle);
    ym_jets_t got;
    ym_jets_t want;
    string text;
    got  = jets[unit];
    want = expected[unit][e];
    if (got === want) return;
    text = $sformatf(
        "%s: event %0d (%s, slot %0d, bank %0d, seed %0d, cone %0d, HT %0d %0d, tau %0d %0d %0d, calibration %0d %0d) differs at %0d",
        ConfigName[unit],
        e,
        event_kind[e],
        want.slot,
        event_token[e].bank,
        event_seed[e],
        event_cone[e],
        event_ht_pt[e],
        event_ht_eta[e],
        event_tau[e].signal_dr2,
        event_tau[e].pi0_pt,
        event_tau[e].iso_rel,
        event_cal[e].enable,
        event_cal[e].shift,
        cycle
    );
    if (got.slot !== want.slot)
      text = {text, $sformatf("\n  slot %0d, expected %0d", got.slot, want.slot)};
    for (int unsigned j = 0; j < NumJets; j++) begin
      if (got.jet[j] !== want.jet[j] || got.exact[j] !== want.exact[j]) begin
        text = {
          text,
          $sformatf(
              "\n  jet %0d %s\n  want  %s",
              j,
              jet_text(
                  got.jet[j], got.exact[j]
              ),
              jet_text(
                  want.jet[j], want.exact[j]
              )
          )
        };
      end
    end
    if (got.ht !== want.ht) begin
      text = {text, $sformatf("\n  ht   %s\n  want %s", ht_text(got.ht), ht_text(want.ht))};
    end
    for (int unsigned i = 0; i < NumIso; i++) begin
      if (got.iso[i] !== want.iso[i]) begin
        text = {
          text,
          $sformatf("\n  iso %0d %s\n  want  %s", i, iso_text(got.iso[i]), iso_text(want.iso[i]))
        };
      end
    end
    for (int unsigned t = 0; t < NumTaus; t++) begin
      if (got.tau[t] !== want.tau[t]) begin
        text = {
          text,
          $sformatf("\n  tau %0d %s\n  want  %s", t, tau_text(got.tau[t]), tau_text(want.tau[t]))
        };
      end
    end
    fail(text);
  endfunction

  // Check both units in one cycle, after the inputs of the cycle have settled
  function automatic void check_outputs(input int unsigned cycle);
    for (int unsigned unit = 0; unit < NumConfigs; unit++) begin
      if (due_event.exists(cycle)) begin
        if (jets[unit].valid !== 1'b1) begin
          fail($sformatf(
               "%s: no jets for event %0d (%s) at cycle %0d",
               ConfigName[unit],
               due_event[cycle],
               event_kind[due_event[cycle]],
               cycle
               ));
        end else begin
          compare(unit, due_event[cycle], cycle);
          checked[unit]++;
          if (checked[unit] % Progress == 0) begin
            $display("tb_ym_jet_cluster: %s: %0d of %0d events checked", ConfigName[unit],
                     checked[unit], due_event.size());
          end
        end
      end else if (jets[unit].valid !== 1'b0 && lost_event.exists(cycle)) begin
        fail($sformatf(
             "%s: jets valid %b at cycle %0d for event %0d (%s), lost at cycle %0d",
             ConfigName[unit],
             jets[unit].valid,
             cycle,
             lost_event[cycle],
             event_kind[lost_event[cycle]],
             event_cut[lost_event[cycle]]
             ));
      end else if (jets[unit].valid !== 1'b0) begin
        fail($sformatf(
             "%s: jets valid %b at cycle %0d, when none are due",
             ConfigName[unit],
             jets[unit].valid,
             cycle
             ));
      end
    end
  endfunction

  // Put noise on every input that carries nothing this cycle
  function automatic void drive_idle();
    weight_beat        = ym_cand_beat_t'(random_bits());
    weight_beat.valid  = 1'b0;
    weight_beat.first  = 1'b0;
    weight_token_valid = 1'b0;
    weight_token       = ym_token_t'(random_bits());
    cand_beat          = ym_cand_beat_t'(random_bits());
    cand_beat.valid    = 1'b0;
    cand_beat.first    = 1'b0;
    cand_token_valid   = 1'b0;
    cand_token         = ym_token_t'(random_bits());
    jtab_req           = 1'b0;
    jtab_write         = 1'($urandom);
    jtab_bank          = 1'($urandom);
    jtab_addr          = JetCalAddrW'($urandom);
    jtab_wdata         = TableWordW'($urandom);
  endfunction

  // Hold each event's jet settings on its bank from its token to its jets, noise otherwise.
  // Drive its HT, isolation, tau and calibration settings in the token cycle only, since the
  // unit must take them there.
  function automatic void drive_banks(input int unsigned cycle, inout int unsigned first_open);
    bank[0] = ym_bank_t'(random_bits());
    bank[1] = ym_bank_t'(random_bits());
    while (first_open < event_start.size() && event_start[first_open] + JetsDelay < cycle) begin
      first_open++;
    end
    for (int unsigned e = first_open; e < event_start.size() && event_start[e] <= cycle; e++) begin
      bank[event_token[e].bank].jet_seed_pt  = event_seed[e];
      bank[event_token[e].bank].jet_cone_dr2 = event_cone[e];
      if (event_start[e] == cycle) begin
        bank[event_token[e].bank].ht_jet_pt         = event_ht_pt[e];
        bank[event_token[e].bank].ht_jet_eta        = event_ht_eta[e];
        bank[event_token[e].bank].iso_e_pt          = event_iso[e].e_pt;
        bank[event_token[e].bank].iso_g_pt          = event_iso[e].g_pt;
        bank[event_token[e].bank].iso_tau_pt        = event_iso[e].tau_pt;
        bank[event_token[e].bank].iso_eg_cone_dr2   = event_iso[e].eg_cone;
        bank[event_token[e].bank].iso_eg_inner_dr2  = event_iso[e].eg_inner;
        bank[event_token[e].bank].iso_tau_cone_dr2  = event_iso[e].tau_cone;
        bank[event_token[e].bank].iso_tau_inner_dr2 = event_iso[e].tau_inner;
        bank[event_token[e].bank].tau_signal_dr2    = event_tau[e].signal_dr2;
        bank[event_token[e].bank].tau_pi0_pt        = event_tau[e].pi0_pt;
        bank[event_token[e].bank].tau_iso_rel       = event_tau[e].iso_rel;
        bank[event_token[e].bank].jet_cal_enable    = event_cal[e].enable;
        bank[event_token[e].bank].jet_cal_shift     = event_cal[e].shift;
      end
    end
  endfunction

  function automatic void drive_streams(input int unsigned cycle);
    if (weight_event.exists(cycle)) begin
      int unsigned e;
      int unsigned k;
      e = weight_event[cycle];
      k = cycle - event_start[e];
      weight_beat = weight_beats[e*CandBeats+k];
      if (cycle > event_cut[e] && event_lost[e]) begin
        weight_beat.first = 1'b0;
      end else if (k == 0) begin
        weight_token_valid = 1'b1;
        weight_token       = event_token[e];
      end
    end
    if (cand_event.exists(cycle)) begin
      int unsigned e;
      int unsigned k;
      e = cand_event[cycle];
      k = cycle - event_start[e] - CandDelay;
      cand_beat = cand_beats[e*CandBeats+k];
      if (cycle > event_cut[e] && event_lost[e]) begin
        cand_beat.first = 1'b0;
      end else if (k == 0) begin
        cand_token_valid = 1'b1;
        cand_token       = event_token[e];
      end
    end
  endfunction

  // Drive the table access of the cycle, the data of a write only
  function automatic void drive_port(input int unsigned cycle);
    if (port_at.exists(cycle)) begin
      jtab_req   = 1'b1;
      jtab_write = port_at[cycle].write;
      jtab_bank  = port_at[cycle].bank;
      jtab_addr  = port_at[cycle].addr;
      if (port_at[cycle].write) jtab_wdata = port_at[cycle].word;
    end
  endfunction

  // Check the word of a read in the cycle after it, and count the table reads of the lookups
  function automatic void check_port(input int unsigned cycle);
    if (cycle > 0 && port_at.exists(cycle - 1) && !port_at[cycle-1].write) begin
      port_reads++;
      for (int unsigned unit = 0; unit < NumConfigs; unit++) begin
        if (jtab_rdata[unit] !== port_at[cycle-1].word) begin
          fail($sformatf(
               "%s: table read of bank %0d word %0d at cycle %0d returned %h, expected %h",
               ConfigName[unit],
               port_at[cycle-1].bank,
               port_at[cycle-1].addr,
               cycle - 1,
               jtab_rdata[unit],
               port_at[cycle-1].word
               ));
        end
      end
    end
    lookups[0] += $countones(u_full.u_calib.lookup_hit);
    lookups[1] += $countones(u_reduced.u_calib.lookup_hit);
  endfunction

  task automatic run(input int unsigned last_cycle);
    int unsigned first_open = 0;
    int unsigned released = 0;
    int unsigned tokens_at_release = 0;
    for (int unsigned cycle = 0; cycle <= last_cycle; cycle++) begin
      @(negedge clk);
      rst_n = !reset_at.exists(cycle);
      if (!rst_n && !reset_at.exists(cycle - 1)) begin
        $display("tb_ym_jet_cluster: reset from cycle %0d", cycle);
      end
      if (released < release_at.size() && release_at[released] == cycle) begin
        released++;
        if (weight_event.exists(cycle) && event_start[weight_event[cycle]] == cycle) begin
          tokens_at_release++;
        end
      end
      pipe_clear = clear_at.exists(cycle);
      drive_idle();
      drive_banks(cycle, first_open);
      drive_streams(cycle);
      drive_port(cycle);
      #(CheckDelay);
      check_outputs(cycle);
      check_port(cycle);

      // Before the first table write, calibration is off and no lookup reads a table
      if (cycle == first_port_cycle) begin
        unwritten_checked = checked[0];
        $display(
            "tb_ym_jet_cluster: %0d events checked with the tables unwritten, %0d and %0d lookups",
            unwritten_checked, lookups[0], lookups[1]);
        if (unwritten_checked == 0 || lookups[0] != 0 || lookups[1] != 0) begin
          fail("calibration off with the tables unwritten is not shown");
        end
      end
    end
    if (tokens_at_release != release_at.size()) begin
      fail($sformatf("%0d of %0d resets end with a token", tokens_at_release, release_at.size()));
    end
  endtask

  initial begin
    string dir;
    int unsigned last_cycle;

    pipe_clear = 1'b0;
    bank       = '0;
    drive_idle();
    foreach (checked[c]) checked[c] = 0;
    foreach (lookups[c]) lookups[c] = 0;

    if (!$value$plusargs("cases=%s", dir)) $fatal(1, "tb_ym_jet_cluster: +cases=DIR is missing");
    load_cases(dir);
    plan_cycles(last_cycle);

    // The first token comes in the cycle that reset ends
    repeat (ResetCycles) @(negedge clk);
    run(last_cycle);

    for (int unsigned unit = 0; unit < NumConfigs; unit++) begin
      $display("tb_ym_jet_cluster: %s: %0d events checked, %0d table lookups", ConfigName[unit],
               checked[unit], lookups[unit]);
      if (checked[unit] != due_event.size()) begin
        fail($sformatf(
             "%s: %0d of %0d events checked", ConfigName[unit], checked[unit], due_event.size()));
      end
    end
    $display("tb_ym_jet_cluster: %0d table reads checked", port_reads);
    if (port_reads == 0 || lookups[0] == 0 || lookups[1] == 0) fail("no table read or lookup");
    if (errors != 0) $fatal(1, "tb_ym_jet_cluster: %0d errors", errors);
    $display("PASS tb_ym_jet_cluster");
    $finish;
  end

  // Reach the antecedents of the calibration assertions
`ifndef SYNTHESIS
  c_lookup_read :
  cover property (@(posedge clk) disable iff (!rst_n) u_full.u_calib.lookup_hit != '0);

  c_port_beside_lookup :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_full.u_calib.lookup_hit != '0 && u_full.u_calib.port_hit != '0);

  c_event_off :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_full.u_calib.sum_valid_i && !u_full.u_calib.enable_i);

  c_settings_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_full.u_calib.index_valid_q && !u_full.u_calib.clear_i ##1 u_full.u_calib.index_valid_q);

  c_clear_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
    u_full.u_calib.clear_i && (u_full.u_calib.index_valid_q || u_full.u_calib.read_valid_q ||
      u_full.u_calib.product_valid_q));
`endif

endmodule

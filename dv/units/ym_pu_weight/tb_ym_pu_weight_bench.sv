// Pile-up weight bench for one configuration

module tb_ym_pu_weight_bench
  import ym_pkg::*;
#(
    parameter ym_cfg_t Cfg  = YmCfgFull,
    parameter string   Name = "full"
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned TrkCap = Cfg.trk_cap;
  localparam int unsigned CluCap = Cfg.clu_cap;
  localparam int unsigned MuCap = Cfg.mu_cap;
  localparam int unsigned Banks = 2;
  localparam int unsigned TableDepth = 256;
  localparam int unsigned NeutralPhase = OffNeutral - OffTrackResult;
  localparam int unsigned TablePhase = OffCandIn - OffTrackResult - 4;
  localparam int unsigned BeatPhase = OffCandIn - OffTrackResult;
  localparam int unsigned DrivePhases = NeutralPhase + 1;
  localparam int unsigned IdleTail = 80;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned ObjFields = 10;
  localparam int unsigned CandFields = 15;
  localparam int unsigned RandomW = 2048;

  // Clears, counted from an event's first track result: with it, early, among the tracks, with
  // the neutrals, at the table read, at the first beat, with the next event's first result, among
  // the beats, at the last beat, and anywhere up to the last beat
  localparam int unsigned ClearFirstEvent = 12;
  localparam int unsigned ClearEvery = 9;
  localparam int unsigned NumClearPhases = 11;
  localparam int unsigned ClearPhase[NumClearPhases-1] = '{
      0,
      1,
      2,
      24,
      NeutralPhase,
      TablePhase,
      BeatPhase,
      SlotCycles,
      80,
      BeatPhase + CandBeats - 1
  };
  localparam int unsigned NoCut = '1;

  typedef logic [Cfg.clu_cap-1:0][Dr2W-1:0] dr2_row_t;
  typedef ym_neutral_t [Cfg.clu_cap-1:0] neutral_row_t;
  typedef ym_muon_t [Cfg.mu_cap-1:0] muon_row_t;

  // Unit under test
  logic pipe_clear;
  ym_bank_t [1:0] bank;
  logic wtab_req;
  logic wtab_write;
  logic wtab_bank;
  logic [7:0] wtab_addr;
  ym_wtab_word_t wtab_wdata;
  ym_wtab_word_t wtab_rdata;
  ym_trk_res_t res;
  dr2_row_t dr2;
  logic res_first;
  logic neutral_valid;
  neutral_row_t neutral;
  muon_row_t muon;
  logic token_valid;
  ym_token_t token;
  ym_cand_beat_t beat;
  logic token_valid_out;
  ym_token_t token_out;

  ym_pu_weight #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pipe_clear_i   (pipe_clear),
      .bank_i         (bank),
      .wtab_req_i     (wtab_req),
      .wtab_write_i   (wtab_write),
      .wtab_bank_i    (wtab_bank),
      .wtab_addr_i    (wtab_addr),
      .wtab_wdata_i   (wtab_wdata),
      .wtab_rdata_o   (wtab_rdata),
      .res_i          (res),
      .dr2_i          (dr2),
      .res_first_i    (res_first),
      .neutral_valid_i(neutral_valid),
      .neutral_i      (neutral),
      .muon_i         (muon),
      .token_valid_i  (token_valid),
      .token_i        (token),
      .beat_o         (beat),
      .token_valid_o  (token_valid_out),
      .token_o        (token_out)
  );

  // Cases
  ym_wtab_word_t table_word[Banks][TableDepth];
  int unsigned event_start[$];
  ym_token_t event_token[$];
  ym_trk_res_t event_res[$];
  dr2_row_t event_dr2[$];
  neutral_row_t event_neutral[$];
  muon_row_t event_muon[$];
  ym_cand_beat_t event_beat[$];
  int unsigned event_cut[$];
  bit event_orphan[$];
  bit clear_at[int unsigned];
  int unsigned clear_count[NumClearPhases];
  int unsigned tight_count = 0;

  int unsigned cycle = 0;
  int unsigned errors = 0;

  assign errors_o = errors;

  always @(posedge clk_i) cycle <= cycle + 1;

  // Random bits for the inputs that carry no event
  function automatic logic [RandomW-1:0] random_bits();
    logic [RandomW-1:0] bits;
    for (int unsigned i = 0; i < RandomW / 32; i++) bits[i*32+:32] = $urandom;
    return bits;
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("tb_ym_pu_weight %s: %s", Name, message);
    if (errors >= MaxErrors) $fatal(1, "tb_ym_pu_weight %s: too many errors", Name);
  endfunction

  function automatic int read_int(input int fd, input string what);
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "tb_ym_pu_weight %s: cannot read %s", Name, what);
    return value;
  endfunction

  function automatic void read_tag(input int fd, input string expected);
    string tag;
    if ($fscanf(fd, "%s", tag) != 1 || tag != expected) begin
      $fatal(1, "tb_ym_pu_weight %s: expected a %s line, found '%s'", Name, expected, tag);
    end
  endfunction

  function automatic ym_obj_t read_obj(input int fd);
    ym_obj_t obj;
    obj.pt      = PtW'(read_int(fd, "pt"));
    obj.eta     = AngleW'(read_int(fd, "eta"));
    obj.phi     = AngleW'(read_int(fd, "phi"));
    obj.z0      = Z0W'(read_int(fd, "z0"));
    obj.charge  = 1'(read_int(fd, "charge"));
    obj.quality = QualW'(read_int(fd, "quality"));
    obj.sat     = 1'(read_int(fd, "sat"));
    obj.em      = 1'(read_int(fd, "em"));
    obj.link    = 3'(read_int(fd, "link"));
    obj.index   = 5'(read_int(fd, "index"));
    return obj;
  endfunction

  function automatic ym_cand_t read_cand(input int fd);
    ym_cand_t cand;
    cand          = '0;
    cand.ctype    = ym_ctype_e'(read_int(fd, "ctype"));
    cand.pt       = PtW'(read_int(fd, "pt"));
    cand.eta      = AngleW'(read_int(fd, "eta"));
    cand.phi      = AngleW'(read_int(fd, "phi"));
    cand.z0       = Z0W'(read_int(fd, "z0"));
    cand.charge   = 1'(read_int(fd, "charge"));
    cand.weight   = WeightW'(read_int(fd, "weight"));
    cand.link     = 3'(read_int(fd, "link"));
    cand.index    = 5'(read_int(fd, "index"));
    cand.sat      = 1'(read_int(fd, "sat"));
    cand.absorbed = 1'(read_int(fd, "absorbed"));
    cand.claimed  = 1'(read_int(fd, "claimed"));
    cand.pt_raw   = PtW'(read_int(fd, "pt_raw"));
    cand.vertex   = 1'(read_int(fd, "vertex"));
    cand.em       = 1'(read_int(fd, "em"));
    return cand;
  endfunction

  function automatic string cand_text(input ym_cand_t c);
    return $sformatf(
        "ctype %0d pt %0d eta %0d phi %0d z0 %0d q %0d w %0d link %0d index %0d sat %0d abs %0d clm %0d raw %0d vtx %0d em %0d px %0d py %0d",
        c.ctype,
        c.pt,
        int'(c.eta),
        c.phi,
        int'(c.z0),
        c.charge,
        c.weight,
        c.link,
        c.index,
        c.sat,
        c.absorbed,
        c.claimed,
        c.pt_raw,
        c.vertex,
        c.em,
        int'(c.px),
        int'(c.py)
    );
  endfunction

  // Read the settings, the table and the events
  task automatic load_cases(input string dir);
    int fd;
    int unsigned events;
    int unsigned bank_index;
    int unsigned address;
    logic [31:0] word;
    string tag;

    fd = $fopen({dir, "/", Name, "_banks.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ym_pu_weight %s: no banks file in %s", Name, dir);
    for (int unsigned b = 0; b < Banks; b++) begin
      // Fill the fields this unit ignores with noise
      bank[b]             = ym_bank_t'(random_bits());
      bank[b].pv_dz       = Z0W'(read_int(fd, "pv_dz"));
      bank[b].cone_dr2    = Dr2W'(read_int(fd, "cone_dr2"));
      bank[b].min_dr2     = Dr2W'(read_int(fd, "min_dr2"));
      bank[b].zone_eta[0] = (AngleW - 1)'(read_int(fd, "zone_eta"));
      bank[b].zone_eta[1] = (AngleW - 1)'(read_int(fd, "zone_eta"));
      bank[b].zone_eta[2] = (AngleW - 1)'(read_int(fd, "zone_eta"));
      bank[b].log_offset  = 10'(read_int(fd, "log_offset"));
    end
    $fclose(fd);

    fd = $fopen({dir, "/", Name, "_table.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ym_pu_weight %s: no table file in %s", Name, dir);
    for (int unsigned i = 0; i < Banks * TableDepth; i++) begin
      if ($fscanf(fd, "%d %d %h", bank_index, address, word) != 3) begin
        $fatal(1, "tb_ym_pu_weight %s: short table file", Name);
      end
      table_word[bank_index][address] = word;
    end
    $fclose(fd);

    fd = $fopen({dir, "/", Name, "_events.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_ym_pu_weight %s: no events file in %s", Name, dir);
    events = read_int(fd, "event count");
    for (int unsigned e = 0; e < events; e++) begin
      ym_token_t tok;
      logic [6*$bits(ym_link_status_t)-1:0] link_bits;
      dr2_row_t row;
      neutral_row_t neutrals;
      muon_row_t muons;
      ym_cand_beat_t expected;

      read_tag(fd, "E");
      event_start.push_back(read_int(fd, "start"));
      event_cut.push_back(NoCut);
      event_orphan.push_back(0);
      tok.event_num   = EventW'(read_int(fd, "event"));
      tok.slot        = SlotW'(read_int(fd, "slot"));
      tok.locked      = 1'(read_int(fd, "locked"));
      tok.bank        = 1'(read_int(fd, "bank"));
      tok.late_commit = 1'(read_int(fd, "late_commit"));
      tok.vtx_missing = 1'(read_int(fd, "vtx_missing"));
      tok.vtx_z0      = Z0W'(read_int(fd, "vtx_z0"));
      if ($fscanf(fd, "%h", link_bits) != 1) $fatal(1, "tb_ym_pu_weight %s: no link status", Name);
      tok.link = link_bits;
      event_token.push_back(tok);

      for (int unsigned j = 0; j < TrkCap; j++) begin
        ym_trk_res_t r;
        read_tag(fd, "T");
        r.valid   = 1'(read_int(fd, "valid"));
        r.obj     = read_obj(fd);
        r.rank    = 6'(read_int(fd, "rank"));
        r.linked  = 1'(read_int(fd, "linked"));
        r.cluster = 6'(read_int(fd, "cluster"));
        r.em      = 1'(read_int(fd, "em"));
        r.claimed = 1'(read_int(fd, "claimed"));
        r.muon    = 3'(read_int(fd, "muon"));
        for (int unsigned c = 0; c < CluCap; c++) row[c] = Dr2W'(read_int(fd, "dr2"));
        event_res.push_back(r);
        event_dr2.push_back(row);
      end

      for (int unsigned c = 0; c < CluCap; c++) begin
        read_tag(fd, "N");
        neutrals[c].valid    = 1'(read_int(fd, "valid"));
        neutrals[c].obj      = read_obj(fd);
        neutrals[c].residual = PtW'(read_int(fd, "residual"));
        neutrals[c].absorbed = 1'(read_int(fd, "absorbed"));
      end
      event_neutral.push_back(neutrals);

      for (int unsigned m = 0; m < MuCap; m++) begin
        read_tag(fd, "M");
        muons[m].valid   = 1'(read_int(fd, "valid"));
        muons[m].obj     = read_obj(fd);
        muons[m].claimed = 1'(read_int(fd, "claimed"));
        muons[m].track   = read_obj(fd);
      end
      event_muon.push_back(muons);

      for (int unsigned k = 0; k < CandBeats; k++) begin
        read_tag(fd, "B");
        expected       = '0;
        expected.valid = 1'b1;
        expected.first = (k == 0);
        expected.beat  = 6'(k);
        expected.lower = read_cand(fd);
        expected.upper = read_cand(fd);
        event_beat.push_back(expected);
      end
    end
    if ($fscanf(fd, "%s", tag) == 1) $fatal(1, "tb_ym_pu_weight %s: events file too long", Name);
    $fclose(fd);
    if (events == 0) $fatal(1, "tb_ym_pu_weight %s: no events", Name);
    $display("tb_ym_pu_weight %s: %0d events read", Name, events);
  endtask

  // Put noise on every input that carries nothing this cycle
  function automatic void drive_idle();
    res           = ym_trk_res_t'(random_bits());
    res.valid     = 1'b0;
    dr2           = dr2_row_t'(random_bits());
    res_first     = 1'b0;
    token_valid   = 1'b0;
    token         = ym_token_t'(random_bits());
    neutral_valid = 1'b0;
    neutral       = neutral_row_t'(random_bits());
    muon          = muon_row_t'(random_bits());
  endfunction

  // Fill both weight tables through the port and read them back
  task automatic load_tables();
    logic [$clog2(Banks)-1:0] last_bank;
    logic [7:0] last_addr;
    bit reading = 0;

    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned i = 0; i < TableDepth; i++) begin
        @(negedge clk_i);
        wtab_req   = 1'b1;
        wtab_write = 1'b1;
        wtab_bank  = 1'(b);
        wtab_addr  = 8'(i);
        wtab_wdata = table_word[b][i];
      end
    end
    for (int unsigned n = 0; n <= Banks * TableDepth; n++) begin
      @(negedge clk_i);
      if (reading && wtab_rdata !== table_word[last_bank][last_addr]) begin
        fail($sformatf(
             "table %0d word %0d reads %h, expected %h",
             last_bank,
             last_addr,
             wtab_rdata,
             table_word[last_bank][last_addr]
             ));
      end
      reading    = n < Banks * TableDepth;
      last_bank  = 1'(n / TableDepth);
      last_addr  = 8'(n % TableDepth);
      wtab_req   = reading;
      wtab_write = 1'b0;
      wtab_bank  = last_bank;
      wtab_addr  = last_addr;
    end
    wtab_req = 1'b0;
    $display("tb_ym_pu_weight %s: both weight tables written and read back", Name);
  endtask

  // Clear the block in some phase of an event. Every event whose first result came at or before
  // the clear is lost, and nothing of it may come out after the clear. Its inputs after the clear
  // are left out, or kept without their first result. The later events move so that the next one
  // comes a slot after its own, or at the earliest, a read-out in the cycle before the clear.
  task automatic plan_clears();
    int unsigned events;
    int unsigned n;
    events = event_start.size();
    n = 0;
    for (int unsigned e = ClearFirstEvent; e + 2 < events; e += ClearEvery) begin
      int unsigned pick;
      int unsigned offset;
      int unsigned clear_cycle;
      int unsigned next;
      int shift;
      bit tight;
      pick = n % NumClearPhases;
      offset = (pick < NumClearPhases - 1) ? ClearPhase[pick] :
          $urandom_range(BeatPhase + CandBeats - 1, 0);
      tight = (n / NumClearPhases) % 2 == 0;
      clear_cycle = event_start[e] + offset;
      clear_at[clear_cycle] = 1'b1;
      clear_count[pick]++;
      next = e + 1;
      for (int unsigned f = 0; f < events; f++) begin
        if (event_cut[f] == NoCut && event_start[f] <= clear_cycle) begin
          event_cut[f] = clear_cycle;
          event_orphan[f] = n % 3 == 1;
          if (f + 1 > next) next = f + 1;
        end
      end
      if (next < events) begin
        int unsigned earliest;
        earliest = clear_cycle - 1 + OffTrackResult;
        shift = tight ? int'(earliest) - int'(event_start[next]) :
            (event_start[next] < earliest) ? int'(earliest) - int'(event_start[next]) : 0;
        if (tight) tight_count++;
        for (int unsigned f = next; f < events; f++) event_start[f] = int'(event_start[f]) + shift;
      end
      n++;
    end
    $display("tb_ym_pu_weight %s: %0d clears planned, %0d followed at once by the next event",
             Name, n, tight_count);
  endtask

  // Drive the events, check every beat, and keep the table port busy
  task automatic run_events();
    int unsigned base;
    int unsigned events;
    int unsigned last_cycle;
    int unsigned checked = 0;
    int unsigned charged_vertex = 0;
    int unsigned muon_vertex = 0;
    int unsigned muon_outside = 0;
    int unsigned charged_em = 0;
    int unsigned neutral_em = 0;
    int unsigned pipe_bank[int unsigned];
    int unsigned beat_event[int unsigned];
    int unsigned beat_index[int unsigned];
    int unsigned input_event[int unsigned];
    bit port_read = 0;
    logic port_bank;
    logic [7:0] port_addr;

    // Lay out the inputs and expected beats by cycle
    events = event_start.size();
    base = cycle + 8;
    last_cycle = 0;
    for (int unsigned e = 0; e < events; e++) begin
      int unsigned start;
      start = base + event_start[e];
      for (int unsigned k = 0; k < CluCap; k++) pipe_bank[start+TablePhase+k] = event_token[e].bank;
      for (int unsigned k = 0; k < DrivePhases; k++) input_event[start+k] = e;
      for (int unsigned k = 0; k < CandBeats; k++) begin
        if (event_cut[e] == NoCut || event_start[e] + BeatPhase + k <= event_cut[e]) begin
          beat_event[start+BeatPhase+k] = e;
          beat_index[start+BeatPhase+k] = k;
        end
      end
      if (start + BeatPhase + CandBeats > last_cycle) last_cycle = start + BeatPhase + CandBeats;
    end
    last_cycle += IdleTail;

    while (cycle < last_cycle) begin
      int unsigned now;
      @(negedge clk_i);
      now = cycle;

      // Check the port read of the cycle before
      if (port_read && wtab_rdata !== table_word[port_bank][port_addr]) begin
        fail($sformatf(
             "port read of table %0d word %0d gives %h, expected %h",
             port_bank,
             port_addr,
             wtab_rdata,
             table_word[port_bank][port_addr]
             ));
      end

      // Check the output
      if (beat_event.exists(now)) begin
        int unsigned   e;
        int unsigned   k;
        ym_cand_beat_t expected;
        e = beat_event[now];
        k = beat_index[now];
        expected = event_beat[e*CandBeats+k];
        if (beat !== expected) begin
          fail($sformatf(
               "event %0d beat %0d differs\n  lower %s\n  want  %s\n  upper %s\n  want  %s",
               e,
               k,
               cand_text(
                   beat.lower
               ),
               cand_text(
                   expected.lower
               ),
               cand_text(
                   beat.upper
               ),
               cand_text(
                   expected.upper
               )
               ));
          if ({beat.valid, beat.first, beat.beat} !== {expected.valid, expected.first, expected.beat}) begin
            fail($sformatf("beat control %b %b %0d", beat.valid, beat.first, beat.beat));
          end
        end

        // Count the vertex bits checked
        if (expected.lower.vertex) charged_vertex++;
        if (expected.upper.ctype == CandMuon && expected.upper.claimed) begin
          if (expected.upper.vertex) muon_vertex++;
          else muon_outside++;
        end

        // Count the em bits checked
        if (expected.lower.em) charged_em++;
        if (expected.upper.em) neutral_em++;

        if (token_valid_out !== (k == 0))
          fail($sformatf("token valid %b on beat %0d", token_valid_out, k));
        if (k == 0 && token_out !== event_token[e]) begin
          fail($sformatf("event %0d token differs", e));
        end
        if (k == CandBeats - 1) begin
          checked++;
          if (checked % 50 == 0) begin
            $display("tb_ym_pu_weight %s: %0d of %0d events checked", Name, checked, events);
          end
        end
      end else if (beat.valid !== 1'b0 || token_valid_out !== 1'b0) begin
        fail($sformatf("output valid between events at cycle %0d", now));
      end

      // Drive the inputs, leaving out those of a lost event after its clear unless they are kept
      // as inputs without their first result
      drive_idle();
      pipe_clear = clear_at.exists(now - base);
      if (pipe_clear) $display("tb_ym_pu_weight %s: clear at cycle %0d", Name, now - base);
      if (input_event.exists(now)) begin
        int unsigned e;
        int unsigned phase;
        bit lost;
        e = input_event[now];
        phase = now - (base + event_start[e]);
        lost = event_cut[e] != NoCut && now - base > event_cut[e];
        if (!lost || event_orphan[e]) begin
          if (phase < TrkCap) begin
            res = event_res[e*TrkCap+phase];
            dr2 = event_dr2[e*TrkCap+phase];
          end
          if (phase == 0 && !lost) begin
            res_first   = 1'b1;
            token_valid = 1'b1;
            token       = event_token[e];
          end
          if (phase == NeutralPhase) begin
            neutral_valid = 1'b1;
            neutral       = event_neutral[e];
            muon          = event_muon[e];
          end
        end
      end

      // Read or rewrite a word of a bank the pipeline is not reading
      port_read  = 0;
      wtab_req   = 1'b0;
      wtab_write = 1'b0;
      if ($urandom_range(1, 0) == 1) begin
        port_bank = 1'($urandom_range(1, 0));
        if (pipe_bank.exists(now)) port_bank = !1'(pipe_bank[now]);
        port_addr  = 8'($urandom_range(TableDepth - 1, 0));
        wtab_req   = 1'b1;
        wtab_write = 1'($urandom_range(1, 0));
        wtab_bank  = port_bank;
        wtab_addr  = port_addr;
        wtab_wdata = table_word[port_bank][port_addr];
        port_read  = !wtab_write;
      end
    end
    for (int unsigned p = 0; p < NumClearPhases; p++) begin
      if (p < NumClearPhases - 1) begin
        $display("tb_ym_pu_weight %s: %0d clears %0d cycles after the first result", Name,
                 clear_count[p], ClearPhase[p]);
      end else begin
        $display("tb_ym_pu_weight %s: %0d clears at a random cycle", Name, clear_count[p]);
      end
      if (clear_count[p] == 0) fail("a clear phase was never exercised");
    end
    if (tight_count == 0) fail("no event followed a clear at once");
    $display(
        "tb_ym_pu_weight %s: vertex bit set on %0d charged candidates and %0d claimed muons, clear on %0d claimed muons",
        Name, charged_vertex, muon_vertex, muon_outside);
    if (muon_vertex == 0 || muon_outside == 0) fail("no claimed muon on one side of the window");
    $display("tb_ym_pu_weight %s: em set on %0d charged and %0d neutral candidates", Name,
             charged_em, neutral_em);
    if (charged_em == 0 || neutral_em == 0) fail("no charged or no neutral candidate with em");
    $display("tb_ym_pu_weight %s: %0d events checked whole, port traffic throughout", Name,
             checked);
  endtask

  initial begin
    string dir;

    done_o     = 1'b0;
    pipe_clear = 1'b0;
    foreach (clear_count[p]) clear_count[p] = 0;
    wtab_req   = 1'b0;
    wtab_write = 1'b0;
    wtab_bank  = 1'b0;
    wtab_addr  = '0;
    wtab_wdata = '0;
    bank       = '0;
    drive_idle();

    if (!$value$plusargs("cases=%s", dir)) $fatal(1, "tb_ym_pu_weight: +cases=DIR is missing");
    load_cases(dir);
    plan_clears();

    wait (rst_ni === 1'b1);
    repeat (4) @(negedge clk_i);
    load_tables();
    run_events();
    done_o = 1'b1;
  end

endmodule

// Event aligner unit test

module tb_ym_event_align;
  import ym_pkg::*;

  localparam int unsigned Seed = 11;
  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned ReleaseDelay = 250;
  localparam int unsigned TimeoutCycles = 16;
  localparam int unsigned StatusMax = 4095;
  localparam longint NoTime = -1;
  localparam int unsigned NumCases = 29;

  typedef enum int {
    OutGood,
    OutCrc,
    OutShort,
    OutLong,
    OutTimeout
  } outcome_e;

  typedef enum int {
    KindAccepted,
    KindDuplicate,
    KindWindow
  } kind_e;

  // One frame as the link receiver reports it, with port cycles
  class Frame;
    int unsigned              link;
    int unsigned              serial;
    longint                   header_time;
    logic        [EventW-1:0] event_num;
    int unsigned              count;
    longint                   object_time [$];
    longint                   end_time;
    outcome_e                 outcome;
    bit                       overcap;
    kind_e                    kind;
    int                       run;
    int                       slot;
    longint                   read_time;
    bit                       counted;
  endclass

  typedef struct {
    int unsigned start;
    int unsigned active_slots;
    int unsigned total_slots;
    int unsigned delay;
    int unsigned relock;
    logic [NumLinks-1:0] enable;
  } run_t;

  typedef struct {
    longint    due;
    ym_token_t token;
    bit        take;
  } token_check_t;

  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  ym_sched_t                           sched;
  ym_static_t                          static_cfg;
  ym_rx_t          [     NumLinks-1:0] rx;
  logic                                pipe_clear = 1'b0;
  ym_carry_t                           clear_carry = '0;
  logic                                bank_active = 1'b0;
  logic                                switch_pending = 1'b0;
  logic            [       EventW-1:0] switch_event = '0;
  logic                                switch_take;
  logic                                late_commit;
  ym_raw_lane_t    [     NumLinks-1:0] lane;
  logic                                token_valid;
  ym_token_t                           token;
  logic                                locked;
  ym_drop_t        [NumAlignDrops-1:0] drop;

  int unsigned                         cap                        [NumLinks];
  Frame                                frames                     [NumLinks] [         $];
  ym_rx_t                              rx_plan                    [NumLinks] [longint];
  longint                              busy_until                 [NumLinks];
  int unsigned                         serial = 0;
  run_t                                runs                       [       $];
  longint                              commits                    [longint];
  longint                              now = 0;
  int unsigned                         errors = 0;

  token_check_t                        token_checks               [       $];
  ym_raw_lane_t                        lane_expected              [NumLinks] [longint];
  longint unsigned                     count_expected             [NumLinks] [NumReasons];
  longint unsigned                     count_seen                 [NumLinks] [NumReasons];
  longint unsigned                     token_dropped              [NumLinks];
  longint unsigned                     token_received             [NumLinks];
  longint unsigned                     carried                    [NumLinks];
  bit                                  clear_plan                 [longint];
  ym_carry_t                           carry_plan                 [longint];
  longint                              read_times                 [       $];
  logic            [     NumLinks-1:0] enable_plan                [longint];
  longint                              enabled_at                 [NumLinks];
  int unsigned                         tokens_checked = 0;
  int unsigned                         seen                       [string];

  // Model state
  bit                                  model_locked;
  logic            [       EventW-1:0] model_expected;
  int                                  model_slot;
  int unsigned                         model_relock_run;
  bit                                  model_taken;
  longint                              model_last_read = -1000000;
  longint                              release_time = NoTime;

  ym_event_align #(
      .Cfg(YmCfgFull)
  ) u_dut (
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
      .lane_o          (lane),
      .token_valid_o   (token_valid),
      .token_o         (token),
      .locked_o        (locked),
      .drop_o          (drop)
  );

  always #1 clk = !clk;

  `include "dv/units/ym_unit_seed.svh"

  // Stimulus planning

  function automatic longint slot_time(int run, int slot, int phase);
    return longint'(runs[run].start) + 64 * slot + phase;
  endfunction

  function automatic logic [WordW-1:0] object_data(int unsigned link, int unsigned frame,
                                                   int unsigned index);
    return {8'(link), 24'(frame), 16'(index), 16'hC0DE};
  endfunction

  function automatic void plan_word(int unsigned link, longint time_at, ym_rx_t word);
    ym_rx_t merged;
    merged = rx_plan[link].exists(time_at) ? rx_plan[link][time_at] : '0;
    if ((merged.obj || merged.garbage) && (word.obj || word.garbage || word.hdr) ||
        merged.hdr && (word.hdr || word.obj) || merged.done && word.done) begin
      $fatal(1, "tb_ym_event_align: two words of link %0d planned at cycle %0d", link, time_at);
    end
    if (word.hdr) begin
      merged.hdr       = 1'b1;
      merged.event_num = word.event_num;
      merged.count     = word.count;
      if (!merged.done) merged.fault = word.fault;
    end
    if (word.obj) begin
      merged.obj       = 1'b1;
      merged.obj_index = word.obj_index;
      merged.obj_data  = word.obj_data;
    end
    if (word.done) begin
      merged.done  = 1'b1;
      merged.fault = word.fault;
    end
    merged.garbage = merged.garbage || word.garbage;
    rx_plan[link][time_at] = merged;
    if (time_at > busy_until[link]) busy_until[link] = time_at;
  endfunction

  function automatic void plan_garbage(int unsigned link, longint time_at);
    ym_rx_t word = '0;
    word.garbage = 1'b1;
    plan_word(link, time_at, word);
  endfunction

  // Plan a frame from its header, object and end cycles
  function automatic Frame plan_frame_at(
      int unsigned link, longint header_time, logic [EventW-1:0] event_num, int unsigned count,
      longint object_time[$], longint end_time, outcome_e outcome);
    Frame   frame = new;
    ym_rx_t word;
    frame.link        = link;
    frame.serial      = serial++;
    frame.header_time = header_time;
    frame.event_num   = event_num;
    frame.count       = count;
    frame.object_time = object_time;
    frame.end_time    = end_time;
    frame.outcome     = outcome;
    frame.overcap     = count > cap[link];
    frames[link].push_back(frame);

    word               = '0;
    word.hdr           = 1'b1;
    word.event_num     = event_num;
    word.count         = CountW'(count);
    word.fault.overcap = frame.overcap;
    plan_word(link, header_time, word);
    foreach (object_time[k]) begin
      word           = '0;
      word.obj       = 1'b1;
      word.obj_index = CountW'(k);
      word.obj_data  = object_data(link, frame.serial, k);
      plan_word(link, object_time[k], word);
    end

    // Leave a frame that a disable cuts short without its end
    if (end_time == NoTime) begin
      frame.end_time = (object_time.size() != 0) ? object_time[$] : header_time;
      return frame;
    end

    word      = '0;
    word.done = 1'b1;
    if (frame.overcap) word.fault.overcap = 1'b1;
    else begin
      unique case (outcome)
        OutCrc: word.fault.crc = 1'b1;
        OutShort: word.fault.short_frame = 1'b1;
        OutLong: word.fault.long_frame = 1'b1;
        OutTimeout: word.fault.timeout = 1'b1;
        default: ;
      endcase
    end
    word.garbage = outcome == OutLong && !frame.overcap && end_time != NoTime &&
        !(rx_plan[link].exists(end_time) && rx_plan[link][end_time].hdr);
    plan_word(link, end_time, word);
    return frame;
  endfunction

  // Plan a frame with evenly spaced objects
  function automatic Frame plan_frame(
      int unsigned link, longint header_time, logic [EventW-1:0] event_num, int unsigned count,
      int unsigned gap = 0, outcome_e outcome = OutGood, int objects = -1);
    longint object_time[$];
    longint time_at = header_time;
    longint end_time;
    int unsigned sent = (objects < 0) ? count : objects;
    for (int unsigned k = 0; k < sent; k++) begin
      time_at += 1 + gap;
      object_time.push_back(time_at);
    end
    end_time = (outcome == OutTimeout) ? time_at + TimeoutCycles + 1 : time_at + 1 + gap;
    return plan_frame_at(link, header_time, event_num, count, object_time, end_time, outcome);
  endfunction

  // Number of objects that fit before a cycle
  function automatic int unsigned fit(int unsigned link, longint header_time, longint limit,
                                      int unsigned want, int unsigned gap);
    longint room = (limit - header_time - 2) / (gap + 1);
    if (room < 0) room = 0;
    return (want < room) ? want : int'(room);
  endfunction

  // Event number carried in slot s of a run
  function automatic logic [EventW-1:0] truth(int run, int slot);
    if (run == 0) return (slot >= 56) ? EventW'(3000 + slot) : EventW'(1000 + slot);
    if (run == 1 && slot >= 60) return EventW'(20000 + 500 + slot);
    return EventW'(20000 * run + slot);
  endfunction

  // Directed cases, one slot each
  function automatic void plan_directed(int run);
    int unsigned delay = runs[run].delay;
    longint      read_at;
    Frame        frame;

    for (int slot = 0; slot < int'(runs[run].active_slots); slot++) begin
      read_at = slot_time(run, slot, delay);
      for (int unsigned l = 0; l < NumLinks; l++) begin
        logic [EventW-1:0] number = truth(run, slot);
        longint header_time;
        int unsigned phase;
        int unsigned count;

        // Majority lock with link 2 one event behind
        if (slot < 4 && l == 2) number = number - 1'b1;

        // Special slots plan their own frames
        if (slot == 34 || slot == 42 || slot == 44 || slot == 48 || slot == 50) continue;
        if (slot >= 36 && slot <= 40 && l == 2) continue;
        if (slot == 46 && l == 1) number = number + 1'b1;
        if (slot == 46 && l == 3) number = number - 2'd2;
        if (slot == 47 && l == 0) begin
          void'(plan_frame(l, slot_time(run, slot, 4), number + 16'd5, 0));
          continue;
        end

        // Sweep the header phase over the window
        phase = (slot >= 2 && slot < 34) ? (slot - 2 + 5 * l) % WindowCycles :
            $urandom_range(0, 31);
        header_time = slot_time(run, slot, phase);
        if (header_time <= busy_until[l]) header_time = busy_until[l] + 1;
        if (header_time > slot_time(run, slot, WindowCycles - 1)) continue;
        count = fit(l, header_time, slot_time(run, slot + 1, 0), $urandom_range(0, cap[l]), 0);
        void'(plan_frame(l, header_time, number, count));
      end

      // Completion at the cycle before the read-out and at the read-out
      if (slot == 34) begin
        void'(plan_frame_at(
            0,
            slot_time(
                run, slot, 0
            ),
            truth(
                run, slot
            ),
            4,
            '{read_at - 50, read_at - 40, read_at - 20, read_at - 2},
            read_at - 1,
            OutGood
        ));
        void'(plan_frame_at(
            1,
            slot_time(
                run, slot, 5
            ),
            truth(
                run, slot
            ),
            4,
            '{read_at - 50, read_at - 40, read_at - 20, read_at - 2},
            read_at,
            OutGood
        ));
        void'(plan_frame_at(
            2,
            slot_time(
                run, slot, 31
            ),
            truth(
                run, slot
            ),
            3,
            '{read_at - 4, read_at - 3, read_at - 2},
            read_at - 1,
            OutGood
        ));
        void'(plan_frame_at(
            3,
            slot_time(
                run, slot, 1
            ),
            truth(
                run, slot
            ),
            3,
            '{read_at - 5, read_at - 1, read_at},
            read_at + 1,
            OutGood
        ));
        void'(plan_frame_at(
            4, slot_time(run, slot, 2), truth(run, slot), 1, '{read_at - 2}, read_at - 1, OutGood
        ));
        void'(plan_frame_at(
            5, slot_time(run, slot, 3), truth(run, slot), 1, '{read_at - 2}, read_at - 1, OutGood
        ));
      end

      // Link 2 resumes in the middle of a frame
      if (slot == 40) begin
        for (int phase = 0; phase < 6; phase++) plan_garbage(2, slot_time(run, slot, phase));
        void'(plan_frame(2, slot_time(run, slot, 8), truth(run, slot), 7));
      end

      // Two headers of one link in one window
      if (slot == 42) begin
        void'(plan_frame(0, slot_time(run, slot, 2), truth(run, slot), 3));
        void'(plan_frame(0, slot_time(run, slot, 20), truth(run, slot), 5));
        void'(plan_frame_at(
            1,
            slot_time(
                run, slot, 3
            ),
            truth(
                run, slot
            ),
            6,
            '{slot_time(run, slot, 4), slot_time(run, slot, 5), slot_time(run, slot, 6)},
            slot_time(
                run, slot, 10
            ),
            OutShort
        ));
        void'(plan_frame(1, slot_time(run, slot, 10), truth(run, slot), 2));
        for (int unsigned l = 2; l < NumLinks; l++) begin
          void'(plan_frame(l, slot_time(run, slot, 12), truth(run, slot), 2));
        end
      end

      // Headers outside the window
      if (slot == 44) begin
        for (int unsigned l = 0; l < 3; l++) begin
          void'(plan_frame(l, slot_time(run, slot, 6), truth(run, slot), 3));
        end
        void'(plan_frame(4, slot_time(run, slot, 31), truth(run, slot), 2));
        void'(plan_frame(4, slot_time(run, slot, 40), truth(run, slot), 3));
        void'(plan_frame(5, slot_time(run, slot, 30), truth(run, slot), 0));
        void'(plan_frame(5, slot_time(run, slot, 32), truth(run, slot), 1));
      end

      // Every frame fault
      if (slot == 48) begin
        void'(plan_frame(0, slot_time(run, slot, 0), truth(run, slot), 5, 0, OutCrc));
        void'(plan_frame(1, slot_time(run, slot, 1), truth(run, slot), 5, 0, OutShort, 2));
        void'(plan_frame(2, slot_time(run, slot, 2), truth(run, slot), 4, 0, OutLong));
        void'(plan_frame(3, slot_time(run, slot, 3), truth(run, slot), 6, 0, OutTimeout, 3));
        void'(plan_frame(4, slot_time(run, slot, 4), truth(run, slot), 20));
        void'(plan_frame(5, slot_time(run, slot, 5), truth(run, slot), 3));
      end

      // Frames that outlast their read-out
      if (slot == 50) begin
        void'(plan_frame(0, slot_time(run, slot, 0), truth(run, slot), 32, 7));
        void'(plan_frame(1, slot_time(run, slot, 1), truth(run, slot), 8));
        void'(plan_frame(2, slot_time(run, slot, 2), truth(run, slot), 10, 19, OutCrc));
        void'(plan_frame(3, slot_time(run, slot, 3), truth(run, slot), 8));
        void'(plan_frame(4, slot_time(run, slot, 4), truth(run, slot), 20, 8));
        void'(plan_frame(5, slot_time(run, slot, 5), truth(run, slot), 1));
      end
    end
  endfunction

  // Objects owed to the next read-out across a disable of link 0. A word sent at port cycle t
  // is parsed in t + 1, so the last word of an enabled link reaches the aligner in the first
  // cycle in which it reads the link as disabled.
  function automatic void plan_disable(int first_run);
    longint stopped = slot_time(first_run - 1, runs[first_run-1].total_slots, 0);
    longint disable_at = stopped + 300;
    longint object_time[$];

    // Out-of-window frames while stopped, the second cut short by the disable
    void'(plan_frame(0, stopped + 80, 16'd7, 5));
    for (int k = 1; k <= 4; k++) object_time.push_back(disable_at - 6 + k);
    void'(plan_frame_at(0, disable_at - 6, 16'd8, 6, object_time, NoTime, OutGood));
    enable_plan[disable_at] = 6'b111110;

    // Re-enable, receive a frame while stopped, then disable and re-enable before the read-out
    stopped = slot_time(first_run, runs[first_run].total_slots, 0);
    enable_plan[stopped+20] = '1;
    void'(plan_frame(0, stopped + 40, 16'd9, 3));
    enable_plan[stopped+100] = 6'b111110;
    enable_plan[stopped+150] = '1;

    // Good frames on the enabled links in every slot of both runs
    for (int run = first_run; run <= first_run + 1; run++) begin
      for (int slot = 0; slot < int'(runs[run].active_slots); slot++) begin
        for (int unsigned l = 0; l < NumLinks; l++) begin
          if (runs[run].enable[l]) begin
            void'(plan_frame(l, slot_time(run, slot, 2 + l), truth(run, slot), 2));
          end
        end
      end
    end
  endfunction

  // Random traffic
  function automatic void plan_random(int run);
    for (int slot = 0; slot < int'(runs[run].active_slots) - 6; slot++) begin
      for (int unsigned l = 0; l < NumLinks; l++) begin
        int unsigned              choice = $urandom_range(0, 99);
        logic        [EventW-1:0] number = truth(run, slot);
        longint                   header_time = slot_time(run, slot, $urandom_range(0, 31));
        int unsigned              count = $urandom_range(0, cap[l]);
        int unsigned              gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0;
        outcome_e                 outcome = OutGood;
        int unsigned              pick;

        // Lock on a tie: links 0 and 1 against links 2 and 4
        if (run == 2 && slot == 0) begin
          if (l != LinkVtx && runs[run].enable[l]) begin
            void'(plan_frame(l, header_time, (l < 2) ? number : number + 16'd7, 2));
          end
          continue;
        end

        if (!runs[run].enable[l] || choice < 8) continue;
        pick = $urandom_range(0, 99);
        if (pick < 5) number = number + 1'b1;
        else if (pick < 10) number = number - 1'b1;
        pick = $urandom_range(0, 99);
        if (pick < 4) outcome = OutCrc;
        else if (pick < 7) outcome = OutShort;
        else if (pick < 10) outcome = OutLong;
        else if (pick < 13) outcome = OutTimeout;
        if ($urandom_range(0, 99) < 5) count = cap[l] + $urandom_range(1, 4);

        // Garbage ahead of the header
        if (choice < 13) begin
          for (int k = 0; k < 3; k++) begin
            if (header_time - 3 + k > busy_until[l]) plan_garbage(l, header_time - 3 + k);
          end
        end

        // Header out of the window
        if (choice >= 13 && choice < 18) header_time = slot_time(run, slot, $urandom_range(32, 60));

        // Slow frame that outlasts its read-out
        if (choice >= 18 && choice < 22) gap = $urandom_range(4, 10);

        if (header_time <= busy_until[l]) header_time = busy_until[l] + 1;
        count = (count > cap[l]) ? count :
            fit(l, header_time, slot_time(run, slot + ((gap > 3) ? 5 : 1), 0), count, gap);
        if (outcome == OutShort && count == 0) outcome = OutGood;
        if (header_time + (count + 2) * (gap + 1) + TimeoutCycles + 2 >= slot_time(
                run, slot + 6, 0
            ))
          continue;
        void'(plan_frame(
            l,
            header_time,
            number,
            count,
            gap,
            outcome,
            (outcome == OutShort) ? int'(count) - 1 : -1
        ));

        // Duplicate header in the same window
        if (choice >= 22 && choice < 27 && busy_until[l] < slot_time(run, slot, 28)) begin
          void'(plan_frame(l, busy_until[l] + 2, number, 2));
        end
      end
    end
  endfunction

  // Decide which header is each link's frame for each slot
  function automatic void classify();
    foreach (frames[l]) begin
      int last_run = -1;
      int last_slot = -1;
      for (int i = 0; i < frames[l].size(); i++) begin
        Frame frame = frames[l][i];
        if (i > 0 && frame.header_time <= frames[l][i-1].header_time) begin
          $fatal(1, "tb_ym_event_align: frames of link %0d planned out of order", l);
        end
        frame.kind = KindWindow;
        frame.run  = -1;
        foreach (runs[r]) begin
          longint relative = frame.header_time - runs[r].start;
          if (relative >= 0 && relative < 64 * longint'(runs[r].total_slots) &&
              relative % 64 < WindowCycles && relative / 64 < runs[r].active_slots) begin
            frame.run = r;
            frame.slot = int'(relative / 64);
            frame.read_time = slot_time(r, frame.slot, runs[r].delay);
            frame.kind = (r == last_run && frame.slot == last_slot) ? KindDuplicate : KindAccepted;
            last_run = r;
            last_slot = frame.slot;
          end
        end
      end
    end
  endfunction

  // Model of the read-out

  function automatic Frame accepted_frame(int unsigned link, int run, int slot);
    for (int i = 0; i < frames[link].size(); i++) begin
      Frame frame = frames[link][i];
      if (frame.kind == KindAccepted && frame.run == run && frame.slot == slot) return frame;
    end
    return null;
  endfunction

  // Objects attributed to a read-out apart from those of its own frame
  function automatic int unsigned pending_objects(int unsigned link, longint read_at);
    int unsigned total = 0;
    for (int i = 0; i < frames[link].size(); i++) begin
      Frame frame = frames[link][i];
      if (frame.end_time < model_last_read || frame.header_time >= read_at) continue;
      foreach (frame.object_time[k]) begin
        longint t = frame.object_time[k];
        if (t < model_last_read || t >= read_at) continue;
        if (frame.kind == KindAccepted && t < frame.read_time) continue;
        total++;
      end
    end
    return total;
  endfunction

  function automatic int unsigned objects_before(Frame frame, longint read_at);
    int unsigned total = 0;
    foreach (frame.object_time[k]) if (frame.object_time[k] < read_at) total++;
    return total;
  endfunction

  function automatic int unsigned saturate(int unsigned value);
    return (value > StatusMax) ? StatusMax : value;
  endfunction

  // Majority number among the given links, ties to the lowest link
  function automatic logic [EventW-1:0] majority(logic [NumLinks-1:0] member,
                                                 logic [NumLinks-1:0][EventW-1:0] number,
                                                 output int unsigned size);
    logic [EventW-1:0] best = '0;
    size = 0;
    for (int unsigned l = 0; l < NumLinks; l++) begin
      int unsigned agree = 0;
      if (!member[l]) continue;
      for (int unsigned k = 0; k < NumLinks; k++) if (member[k] && number[k] == number[l]) agree++;
      if (agree > size) begin
        size = agree;
        best = number[l];
      end
    end
    return best;
  endfunction

  // Objects of lost events handed over at the cut: mostly none, sometimes a few, and now and then
  // enough to saturate a count
  function automatic ym_carry_t plan_carry();
    ym_carry_t   carry = '0;
    int unsigned pick = $urandom_range(0, 9);
    if (pick >= 6) begin
      for (int unsigned l = 0; l < NumLinks; l++) carry[l] = CountW'($urandom_range(0, 40));
    end
    if (pick == 9) carry[$urandom_range(0, NumLinks-1)] = CountW'(StatusMax - $urandom_range(0, 8));
    return carry;
  endfunction

  function automatic void model_read_out(int run, int slot, longint read_at);
    ym_token_t                              expected = '0;
    ym_carry_t                              carry = plan_carry();
    Frame                                   frame                [NumLinks];
    logic        [NumLinks-1:0]             good = '0;
    logic        [NumLinks-1:0][EventW-1:0] number = '0;
    int unsigned                            pending              [NumLinks];
    int unsigned                            own                  [NumLinks];
    logic        [NumLinks-1:0]             used = '0;
    bit                                     take = 0;

    // Classify each link's contribution
    for (int unsigned l = 0; l < NumLinks; l++) begin
      pending[l] = pending_objects(l, read_at);
      if (!runs[run].enable[l]) continue;
      frame[l] = accepted_frame(l, run, slot);
      own[l]   = (frame[l] == null) ? 0 : objects_before(frame[l], read_at);
      if (frame[l] != null) begin
        number[l] = frame[l].event_num;
        good[l]   = !frame[l].overcap && frame[l].end_time < read_at && frame[l].outcome == OutGood;
      end
    end

    // Lock and relock, starting unlocked in each run
    if (slot == 0) begin
      model_locked     = 1'b0;
      model_relock_run = 0;
    end
    if (model_locked) model_expected = model_expected + EventW'(slot - model_slot);
    model_slot = slot;
    if (!model_locked) begin
      int unsigned size;
      if (good != '0) begin
        seen["lock"]++;
        model_expected   = majority(good, number, size);
        model_locked     = 1'b1;
        model_relock_run = 0;
      end
    end else begin
      logic [NumLinks-1:0] other = '0;
      logic [EventW-1:0] other_number;
      int unsigned m = 0;
      int unsigned o;
      for (int unsigned l = 0; l < NumLinks; l++) begin
        if (good[l] && number[l] == model_expected) m++;
        other[l] = good[l] && number[l] != model_expected;
      end
      other_number = majority(other, number, o);
      if (o > m) begin
        model_relock_run++;
        if (model_relock_run >= runs[run].relock) begin
          seen["relock"]++;
          model_expected   = other_number;
          model_relock_run = 0;
        end
      end else begin
        model_relock_run = 0;
      end
    end
    for (int unsigned l = 0; l < NumLinks; l++) begin
      used[l] = model_locked && good[l] && number[l] == model_expected;
    end

    // Bank switch at the token
    if (model_locked && switch_pending && !model_taken && event_at_or_after(
            model_expected, switch_event
        )) begin
      take                 = 1'b1;
      model_taken          = 1'b1;
      expected.late_commit = model_expected != switch_event;
      seen[(model_expected!=switch_event)?"late switch" : "switch"]++;
    end
    expected.event_num    = model_locked ? model_expected : '0;
    expected.slot         = SlotW'(slot);
    expected.locked       = model_locked;
    expected.bank         = take ? !bank_active : bank_active;

    // Status, lanes and counters
    carry_plan[read_at+1] = carry;
    read_times.push_back(read_at);
    for (int unsigned l = 0; l < NumLinks; l++) begin
      ym_link_status_t status = '0;
      if (carry[l] != '0) seen["carry"]++;
      if (pending[l] != 0 && enabled_at[l] > model_last_read) begin
        seen["objects owed across a disable"]++;
      end
      if (!runs[run].enable[l]) begin
        status.received = 12'(saturate(pending[l] + carry[l]));
        status.dropped  = status.received;
        carried[l] += status.dropped - saturate(pending[l]);
        if (carry[l] != '0) seen["carry on a disabled link"]++;
        if (pending[l] != 0) seen["objects owed to a disabled link"]++;
        expected.link[l] = status;
        continue;
      end
      status.received = 12'(saturate(own[l] + pending[l]));
      status.dropped  = 12'(saturate(own[l] + pending[l]));
      if (frame[l] == null) begin
        status.fault.silent = 1'b1;
        count_expected[l][ReasonSilent]++;
      end else begin
        int unsigned total = frame[l].object_time.size();
        frame[l].counted = 1'b1;
        if (frame[l].overcap) begin
          status.fault.overcap = 1'b1;
          count_expected[l][ReasonOvercap] += total;
        end else if (frame[l].end_time < read_at && frame[l].outcome != OutGood) begin
          unique case (frame[l].outcome)
            OutCrc: begin
              status.fault.crc = 1'b1;
              count_expected[l][ReasonCrc] += total;
            end
            OutShort: begin
              status.fault.short_frame = 1'b1;
              count_expected[l][ReasonShort] += total;
            end
            OutLong: begin
              status.fault.long_frame = 1'b1;
              count_expected[l][ReasonLong] += total;
            end
            default: begin
              status.fault.timeout = 1'b1;
              count_expected[l][ReasonTimeout] += total;
            end
          endcase
        end else if (frame[l].end_time >= read_at) begin
          status.fault.incomplete = 1'b1;
          count_expected[l][ReasonIncomplete] += total;
        end else if (!used[l]) begin
          logic [EventW-1:0] distance = number[l] - model_expected;
          status.fault.rejected = 1'b1;
          count_expected[l][distance[EventW-1]?ReasonStale : ReasonSkipped] += total;
        end else begin
          status.dropped = 12'(saturate(pending[l]));
          foreach (frame[l].object_time[k]) begin
            lane_expected[l][read_at+OffAlignOut+k] = '{
                valid: 1'b1,
                index: 5'(k),
                data: object_data(l, frame[l].serial, k)
            };
          end
        end
      end
      begin
        int unsigned dropped = status.dropped;
        status.received = 12'(saturate(int'(status.received) + carry[l]));
        status.dropped  = 12'(saturate(dropped + carry[l]));
        carried[l] += status.dropped - dropped;
        if (dropped + carry[l] > StatusMax) seen["carry saturated"]++;
      end
      expected.link[l] = status;
      if (status.fault.silent) seen["silent"]++;
      if (status.fault.incomplete) seen["incomplete"]++;
      if (status.fault.rejected) begin
        logic [EventW-1:0] distance = number[l] - model_expected;
        seen[distance[EventW-1]?"stale" : "skipped"]++;
      end
      if (status.fault.crc) seen["crc"]++;
      if (status.fault.short_frame) seen["short"]++;
      if (status.fault.long_frame) seen["long"]++;
      if (status.fault.timeout) seen["timeout"]++;
      if (status.fault.overcap) seen["overcap"]++;
      if (status.fault == '0 && frame[l] != null) begin
        seen["used"]++;
        if (frame[l].end_time == read_at - 1) seen["used, complete one cycle before read-out"]++;
      end
      if (status.fault.incomplete && frame[l].end_time == read_at) begin
        seen["incomplete, complete at read-out"]++;
      end
      if (frame[l] != null && frame[l].end_time >= read_at) seen["frame outlasting read-out"]++;
    end
    token_checks.push_back('{due: read_at + OffAlignOut, token: expected, take: take});
    model_last_read = read_at;
  endfunction

  // A clear abandons the lanes of a read-out that started two or more cycles before it. A read-out
  // that starts in the cycle before the clear or with it goes on as usual.
  function automatic void model_clear(longint clear_at, bit read_now);
    longint last = NoTime;
    int unsigned abandoned = 0;
    foreach (read_times[i]) if (read_times[i] <= clear_at - 2) last = read_times[i];
    for (longint t = clear_at + 1; last != NoTime && t < last + OffAlignOut + MaxLinkCap; t++) begin
      for (int unsigned l = 0; l < NumLinks; l++) begin
        if (lane_expected[l].exists(t)) begin
          lane_expected[l].delete(t);
          abandoned++;
        end
      end
    end
    if (read_now) seen["clear with a read-out start"]++;
    else if (read_times.size() != 0 && read_times[$] == clear_at - 1) seen["clear at a cut"]++;
    else if (last == clear_at - 2) seen["clear at a token"]++;
    if (abandoned != 0) seen["clear abandoning lanes"]++;
    if (!sched.running) seen["clear while stopped"]++;
    $display("tb_ym_event_align: cycle %0d, clear, %0d lane words abandoned", clear_at, abandoned);
  endfunction

  // Counters of the frames that no read-out decides
  function automatic void model_frame_counters();
    longint t;
    foreach (frames[l]) begin
      for (int i = 0; i < frames[l].size(); i++) begin
        Frame frame = frames[l][i];
        int unsigned total = frame.object_time.size();
        if (frame.kind == KindDuplicate) begin
          count_expected[l][ReasonDuplicate] += total;
          seen["duplicate"]++;
        end
        if (frame.kind == KindWindow) begin
          count_expected[l][ReasonWindow] += total;
          seen["out of window"]++;
        end
        if (frame.kind == KindAccepted && !frame.counted) begin
          $error("frame %0d of link %0d was never read out", frame.serial, l);
          errors++;
        end
      end
      if (rx_plan[l].first(t)) begin
        do begin if (rx_plan[l][t].garbage) count_expected[l][ReasonGarbage]++;
            end while (rx_plan[l].next(t));
      end
    end
  endfunction

  // Checks

  function automatic string status_text(ym_link_status_t status);
    return $sformatf("fault %08b rcv %0d drop %0d", status.fault, status.received, status.dropped);
  endfunction

  task automatic check_outputs();
    // Flag unknown valid bits, because the checks below read X as low
    if ($isunknown({token_valid, locked, switch_take, late_commit})) begin
      errors++;
      $error("cycle %0d: unknown token_valid, locked, switch_take or late_commit", now);
    end
    for (int unsigned p = 0; p < NumAlignDrops; p++) begin
      if ($isunknown(drop[p].valid) || (drop[p].valid && $isunknown(drop[p]))) begin
        errors++;
        $error("cycle %0d: unknown bits in drop report %0d", now, p);
      end
    end

    // Token
    if (token_checks.size() != 0 && token_checks[0].due == now) begin
      token_check_t check = token_checks.pop_front();
      tokens_checked++;
      if (!token_valid) begin
        $error("cycle %0d: no token for slot %0d", now, check.token.slot);
        errors++;
      end else begin
        for (int unsigned l = 0; l < NumLinks; l++) begin
          token_received[l] += token.link[l].received;
          token_dropped[l] += token.link[l].dropped;
        end
        if (token !== check.token) begin
          errors++;
          $error(
              "cycle %0d slot %0d: token ev %0d locked %0d bank %0d late %0d, expected ev %0d locked %0d bank %0d late %0d",
              now, check.token.slot, token.event_num, token.locked, token.bank, token.late_commit,
              check.token.event_num, check.token.locked, check.token.bank, check.token.late_commit);
          for (int unsigned l = 0; l < NumLinks; l++) begin
            $display("  link %0d: got %s, expected %s", l, status_text(token.link[l]), status_text(
                     check.token.link[l]));
          end
        end
        if (switch_take !== check.take || late_commit !== check.token.late_commit) begin
          errors++;
          $error("cycle %0d: switch_take %0d late_commit %0d", now, switch_take, late_commit);
        end
      end
    end else if (token_valid) begin
      errors++;
      $error("cycle %0d: unexpected token", now);
    end

    // Lanes
    for (int unsigned l = 0; l < NumLinks; l++) begin
      ym_raw_lane_t want = lane_expected[l].exists(now) ? lane_expected[l][now] : '0;
      if (lane_expected[l].exists(now)) lane_expected[l].delete(now);
      if (lane[l] !== want) begin
        errors++;
        $error("cycle %0d link %0d: lane %0d/%0d/%h, expected %0d/%0d/%h", now, l, lane[l].valid,
               lane[l].index, lane[l].data, want.valid, want.index, want.data);
      end
    end

    // Drop reports
    for (int unsigned p = 0; p < NumAlignDrops; p++) begin
      if (drop[p].valid) begin
        if (drop[p].link != 3'(p / 2) || drop[p].count == '0) begin
          errors++;
          $error("cycle %0d: drop report on port %0d names link %0d with count %0d", now, p,
                 drop[p].link, drop[p].count);
        end
        count_seen[p/2][drop[p].reason] += drop[p].count;
      end
    end
    if (errors > 10) $fatal(1, "tb_ym_event_align: too many errors");
  endtask

  // Drivers

  task automatic drive_cycle();
    ym_sched_t next = '0;
    logic [NumLinks-1:0] enable_before = static_cfg.link_enable;
    foreach (runs[r]) begin
      longint relative = now - runs[r].start;
      if (relative >= 0 && relative < 64 * longint'(runs[r].total_slots)) begin
        longint read_relative = relative - runs[r].delay;
        next.running    = 1'b1;
        next.phase      = 6'(relative % 64);
        next.slot       = SlotW'(relative / 64);
        next.slot_start = next.phase == 0;
        next.accept     = relative / 64 < runs[r].active_slots;
        if (read_relative >= 0 && read_relative % 64 == 0 &&
            read_relative / 64 < runs[r].active_slots) begin
          next.readout      = 1'b1;
          next.readout_slot = SlotW'(read_relative / 64);
        end
        static_cfg.link_enable = runs[r].enable;
        static_cfg.relock      = 8'(runs[r].relock);
      end
    end
    sched = next;

    // Link enable writes between runs
    if (enable_plan.exists(now)) static_cfg.link_enable = enable_plan[now];
    for (int unsigned l = 0; l < NumLinks; l++) begin
      if (static_cfg.link_enable[l] && !enable_before[l]) enabled_at[l] = now;
    end

    // Settings bank control
    if (release_time == now) begin
      switch_pending = 1'b0;
      model_taken    = 1'b0;
    end
    if (commits.exists(now)) begin
      if (switch_pending) $fatal(1, "tb_ym_event_align: commit planned while a switch is pending");
      switch_pending = 1'b1;
      switch_event   = EventW'(commits[now]);
    end
    if (switch_take) begin
      bank_active  = !bank_active;
      release_time = now + ReleaseDelay;
    end

    for (int unsigned l = 0; l < NumLinks; l++) begin
      rx[l] = rx_plan[l].exists(now - RxLatency) ? rx_plan[l][now-RxLatency] : '0;
    end

    // Clear, and the carry, which only the cut may take
    pipe_clear = clear_plan.exists(now);
    if (pipe_clear) model_clear(now, next.readout);
    if (carry_plan.exists(now)) begin
      clear_carry = carry_plan[now];
    end else begin
      for (int unsigned l = 0; l < NumLinks; l++) clear_carry[l] = CountW'($urandom());
    end

    if (next.readout) begin
      int run = -1;
      foreach (runs[r]) if (now >= runs[r].start) run = r;
      model_read_out(run, int'(next.readout_slot), now);
    end
  endtask

  initial begin
    int unsigned seed;
    longint end_time;
    seed = mix_seed(Seed);
    void'($urandom(seed));

    for (int unsigned l = 0; l < NumLinks; l++) begin
      cap[l] = (l == LinkMu) ? YmCfgFull.mu_link_cap : (l == LinkVtx) ? VtxLinkCap :
          (l >= LinkClu0) ? YmCfgFull.clu_link_cap : YmCfgFull.trk_link_cap;
      busy_until[l] = 0;
      enabled_at[l] = NoTime;
    end

    // Runs: directed cases, then random traffic at the shortest and longest read-out delays
    runs.push_back('{start: 100, active_slots: 64, total_slots: 70, delay: 128, relock: 4,
                   enable: '1});
    runs.push_back('{start: 100 + 64 * 72, active_slots: 120, total_slots: 125, delay: 68,
                   relock: 2, enable: '1});
    runs.push_back('{start: 100 + 64 * 200, active_slots: 60, total_slots: 65, delay: 224,
                   relock: 1, enable: 6'b110111});

    // Runs for the clear: read-outs two cycles and one cycle before phase 0, and in the middle
    runs.push_back('{start: 100 + 64 * 270, active_slots: 40, total_slots: 45, delay: 190,
                   relock: 3, enable: '1});
    runs.push_back('{start: 100 + 64 * 320, active_slots: 40, total_slots: 45, delay: 191,
                   relock: 2, enable: 6'b101111});
    runs.push_back('{start: 100 + 64 * 370, active_slots: 30, total_slots: 35, delay: 170,
                   relock: 1, enable: '1});

    // Runs for a disable of link 0 while stopped, the first with it disabled
    runs.push_back('{start: 100 + 64 * 420, active_slots: 3, total_slots: 5, delay: 100,
                   relock: 1, enable: 6'b111110});
    runs.push_back('{start: 100 + 64 * 430, active_slots: 3, total_slots: 5, delay: 100,
                   relock: 1, enable: '1});
    plan_directed(0);
    for (int run = 1; run < 6; run++) plan_random(run);
    plan_disable(6);
    classify();

    // Clears at phase 0 of some slots of every run, and one while the timer is stopped
    foreach (runs[r]) begin
      for (int slot = 8; slot < int'(runs[r].active_slots); slot += 9) begin
        clear_plan[slot_time(r, slot, 0)] = 1'b1;
      end
    end
    clear_plan[runs[1].start-20]     = 1'b1;

    // Bank commits: named ahead, inside the named slot before and after its read-out, and past
    commits[slot_time(0, 5, 10)]     = truth(0, 12);
    commits[slot_time(0, 20, 40)]    = truth(0, 20);
    commits[slot_time(0, 26, 128+1)] = truth(0, 26);
    commits[slot_time(0, 33, 1)]     = truth(0, 20);
    commits[slot_time(0, 52, 0)]     = 16'd2000;
    commits[slot_time(1, 30, 0)]     = truth(1, 40);
    commits[slot_time(2, 20, 0)]     = truth(2, 21);

    static_cfg                       = '0;
    static_cfg.link_enable           = '1;
    static_cfg.relock                = 8'd4;
    sched                            = '0;
    rx                               = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    end_time = runs[runs.size()-1].start + 64 * runs[runs.size()-1].total_slots + 400;
    while (now < end_time) begin
      @(negedge clk);
      now++;
      if (now > MaxCycles) $fatal(1, "tb_ym_event_align: watchdog expired at cycle %0d", now);
      check_outputs();
      drive_cycle();
      if (sched.readout && sched.readout_slot % 20 == 0) begin
        $display("tb_ym_event_align: cycle %0d, read-out of slot %0d, %0d tokens checked", now,
                 sched.readout_slot, tokens_checked);
      end
    end

    // Counters and the balance of the records against them
    model_frame_counters();
    for (int unsigned l = 0; l < NumLinks; l++) begin
      longint unsigned counted;
      counted = 0;
      for (int unsigned r = 0; r < NumReasons; r++) begin
        if (count_seen[l][r] != count_expected[l][r]) begin
          errors++;
          $error("link %0d reason %0d: counted %0d, expected %0d", l, r, count_seen[l][r],
                 count_expected[l][r]);
        end
        if (r != ReasonGarbage && r != ReasonSilent) counted += count_seen[l][r];
      end
      $display("tb_ym_event_align: link %0d received %0d, dropped %0d, carried %0d, counters %0d",
               l, token_received[l], token_dropped[l], carried[l], counted);
      if (counted + carried[l] != token_dropped[l]) begin
        errors++;
        $error("link %0d: records drop %0d objects, counters and carries %0d", l, token_dropped[l],
               counted + carried[l]);
      end
    end
    if (token_checks.size() != 0) begin
      errors++;
      $error("%0d tokens never came", token_checks.size());
    end
    foreach (seen[kind]) $display("tb_ym_event_align: %0d times %s", seen[kind], kind);
    if (seen.size() != NumCases) begin
      $fatal(1, "tb_ym_event_align: %0d of %0d cases were exercised", seen.size(), NumCases);
    end
    if (errors != 0) $fatal(1, "tb_ym_event_align: %0d errors", errors);
    $display("tb_ym_event_align: %0d tokens checked", tokens_checked);
    $display("PASS tb_ym_event_align");
    $finish;
  end

endmodule

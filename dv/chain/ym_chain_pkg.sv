// yurt-met chain environment

package ym_chain_pkg;

  import ym_pkg::*;
  import ym_model_pkg::*;

  localparam int NumMembers = 8;

  // Random numbers of one member, the same in every simulator
  class ym_random;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = 64'(seed) ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    // Xorshift with a multiplied output
    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int range(int low, int high);
      longint span = longint'(high) - longint'(low) + 1;
      longint value = longint'(next() >> 33);
      return low + int'(value % span);
    endfunction
  endclass

  // What a hop does to the transfer of one event
  typedef enum bit [1:0] {
    HopPass,
    HopDrop,
    HopDelay,
    HopIncomplete
  } ym_hop_action_e;

  // One cascade hop between two members, with the faults planned on it
  class ym_cascade_hop;
    ym_hop_action_e action[int];
    int             delay[int];
    ym_casc_out_t   replay      [$];
    int             collisions;
    int             altered;

    function new();
      collisions = 0;
      altered = 0;
    endfunction

    function void plan(bit [15:0] event_num, ym_hop_action_e kind, int cycles);
      action[event_num] = kind;
      delay[event_num]  = cycles;
    endfunction

    // Transfer seen by the downstream member in the given cycle
    function ym_casc_bits_t pass(longint cycle, ym_casc_bits_t upstream);
      ym_casc_bits_t value = upstream;
      int number = int'(upstream[91:76]);
      ym_casc_out_t late;
      if (upstream[92] && action.exists(number)) begin
        case (action[number])
          HopDrop: value = '0;
          HopDelay: begin
            value = '0;
            late.cycle = cycle + delay[number];
            late.value = upstream;
            late.slot = 0;
            replay.push_back(late);
          end
          HopIncomplete: value[1] = 1'b1;
          default: ;
        endcase
        if (value != upstream) altered++;
      end
      if (replay.size() > 0 && replay[0].cycle == cycle) begin
        if (value[92]) collisions++;
        value = replay.pop_front().value;
      end
      return value;
    endfunction

    // Delayed transfer due in the given cycle, if any
    function bit replay_due(longint cycle, output ym_casc_bits_t value);
      value = '0;
      if (replay.size() == 0 || replay[0].cycle != cycle) return 0;
      value = replay[0].value;
      return 1;
    endfunction
  endclass

  // APB transfer of one member's master
  class ym_apb_request;
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [ 3:0] strb;
    bit        done;
    bit [31:0] rdata;
    bit        err;
  endclass

  // Sums and flags of one member's record of one event
  typedef struct {
    bit            present;
    longint        cand_px;
    longint        cand_py;
    longint        cand_pt;
    longint        local_px;
    longint        local_py;
    longint        local_pt;
    longint        merged_px;
    longint        merged_py;
    longint        merged_pt;
    bit            saturated;
    bit            merged_partial;
    bit            incomplete;
    bit            head;
    bit            sent;
    ym_casc_bits_t transfer;
  } ym_member_sums_t;

  class ym_chain_event;
    bit              [15:0] event_num;
    ym_member_sums_t        member    [NumMembers];
    bit                     restart   [NumMembers];
    int                     flag_at;

    function new(bit [15:0] number);
      event_num = number;
      flag_at   = NumMembers;
      foreach (member[index]) begin
        member[index].present = 0;
        member[index].sent = 0;
        restart[index] = 0;
      end
    endfunction
  endclass

  // Sums across the chain, from the records and cascade transfers of every member
  class ym_chain_check;
    ym_chain_event        events[bit           [15:0]];
    bit            [15:0] order           [$];
    int                   errors;
    int                   checked;
    int                   complete;
    int                   full_chain;
    int                   incomplete_seen;
    int                   records;
    longint               largest;

    function new();
      errors = 0;
      checked = 0;
      complete = 0;
      full_chain = 0;
      incomplete_seen = 0;
      records = 0;
      largest = 0;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= 30) $display("ERROR chain: %s", message);
    endfunction

    function ym_chain_event entry(bit [15:0] event_num);
      if (!events.exists(event_num)) begin
        events[event_num] = new(event_num);
        order.push_back(event_num);
      end
      return events[event_num];
    endfunction

    // The chain restarts at every member whose partial is lost or late
    function void expect_break(bit [15:0] event_num, int member);
      ym_chain_event state = entry(event_num);
      state.restart[member] = 1;
    endfunction

    // A member is sent an incomplete flag with otherwise whole sums
    function void expect_flag(bit [15:0] event_num, int member);
      ym_chain_event state = entry(event_num);
      if (member < state.flag_at) state.flag_at = member;
    endfunction

    // Whole record of a locked event
    function void add_record(int member, ym_beat_t beats[$]);
      ym_chain_event state;
      ym_member_sums_t sums;
      ym_beat_t sums_beat;
      if (beats.size() != RecordBeats || !beats[BeatHeader][32] || beats[BeatHeader][33]) return;
      records++;
      state = entry(beats[BeatHeader][15:0]);
      if (state.member[member].present)
        error($sformatf("member %0d sent event %0d twice", member, state.event_num));
      sums = state.member[member];
      sums.present = 1;
      sums.cand_px = 0;
      sums.cand_py = 0;
      sums.cand_pt = 0;
      for (int beat = 1; beat <= CandBeats; beat++) begin
        for (int half = 0; half < 2; half++) begin
          bit [127:0] cand = beats[beat][128*half+:128];
          sums.cand_px += sext(longint'(cand[74:59]), 16);
          sums.cand_py += sext(longint'(cand[90:75]), 16);
          sums.cand_pt += longint'(cand[15:2]);
        end
      end
      sums_beat = beats[BeatSums];
      sums.local_px = sext(longint'(sums_beat[73:49]), 25);
      sums.local_py = sext(longint'(sums_beat[48:24]), 25);
      sums.local_pt = longint'(sums_beat[23:0]);
      sums.merged_px = sext(longint'(sums_beat[147:123]), 25);
      sums.merged_py = sext(longint'(sums_beat[122:98]), 25);
      sums.merged_pt = longint'(sums_beat[97:74]);
      sums.saturated = sums_beat[177];
      sums.merged_partial = sums_beat[178];
      sums.incomplete = sums_beat[179];
      sums.head = sums_beat[180];
      state.member[member] = sums;
    endfunction

    // Transfer on a member's cascade output
    function void add_transfer(int member, ym_casc_bits_t value);
      ym_chain_event state = entry(value[91:76]);
      if (state.member[member].sent)
        error($sformatf("member %0d forwarded event %0d twice", member, state.event_num));
      state.member[member].sent = 1;
      state.member[member].transfer = value;
    endfunction

    // Compare every member of every event with the exact sums of the members before it
    function void check_all();
      foreach (order[index]) check_event(events[order[index]]);
    endfunction

    function longint abs_sum(longint value);
      return value < 0 ? -value : value;
    endfunction

    function void check_event(ym_chain_event state);
      int start = 0;
      bit flagged = 0;
      bit whole = 1;
      longint px, py, pt;
      for (int member = 0; member < NumMembers; member++) begin
        ym_member_sums_t sums = state.member[member];
        string name = $sformatf("event %0d member %0d", state.event_num, member);
        if (state.restart[member] && member > 0) start = member;
        if (member >= state.flag_at) flagged = 1;
        if (!sums.present) begin
          whole = 0;
          start = member + 1;
          if (sums.sent) error({name, ": forwarded a partial without a record"});
          continue;
        end
        checked++;

        // Local sums are the sums of the record's own candidates
        if (sums.local_px != sums.cand_px || sums.local_py != sums.cand_py ||
            sums.local_pt != sums.cand_pt)
          error($sformatf(
                "%s: local sums (%0d, %0d, %0d), candidates add up to (%0d, %0d, %0d)",
                name,
                sums.local_px,
                sums.local_py,
                sums.local_pt,
                sums.cand_px,
                sums.cand_py,
                sums.cand_pt
                ));

        // Exact sum of the members since the chain last restarted
        px = 0;
        py = 0;
        pt = 0;
        for (int other = start; other <= member; other++) begin
          px += state.member[other].cand_px;
          py += state.member[other].cand_py;
          pt += state.member[other].cand_pt;
        end
        if (sums.merged_px != px || sums.merged_py != py || sums.merged_pt != pt)
          error($sformatf(
                "%s: merged sums (%0d, %0d, %0d), members %0d to %0d add up to (%0d, %0d, %0d)",
                name,
                sums.merged_px,
                sums.merged_py,
                sums.merged_pt,
                start,
                member,
                px,
                py,
                pt
                ));
        if (sums.saturated)
          error({name, ": saturated, although eight members of full-scale candidates fit"});
        if (sums.head != (member == 0)) error($sformatf("%s: head flag %b", name, sums.head));
        if (sums.merged_partial != (member > start))
          error($sformatf(
                "%s: merged_partial %b, expected %b", name, sums.merged_partial, member > start));
        if (sums.incomplete != (start > 0 || flagged))
          error($sformatf(
                "%s: incomplete %b, expected %b", name, sums.incomplete, start > 0 || flagged));
        if (sums.incomplete) incomplete_seen++;
        if (abs_sum(sums.merged_px) > largest) largest = abs_sum(sums.merged_px);
        if (abs_sum(sums.merged_py) > largest) largest = abs_sum(sums.merged_py);
        if (sums.merged_pt > largest) largest = sums.merged_pt;

        // The forwarded partial carries the record's merged sums and flags
        if (!sums.sent) begin
          error({name, ": no cascade transfer"});
        end else if (sums.transfer[75:51] != 25'(sums.merged_px) ||
                     sums.transfer[50:26] != 25'(sums.merged_py) ||
                     sums.transfer[25:2] != 24'(sums.merged_pt) ||
                     sums.transfer[1] != sums.incomplete || sums.transfer[0] != sums.saturated) begin
          error($sformatf("%s: cascade transfer %h differs from the record", name, sums.transfer));
        end
      end
      complete++;
      if (whole && start == 0 && !flagged) full_chain++;
    endfunction
  endclass

endpackage

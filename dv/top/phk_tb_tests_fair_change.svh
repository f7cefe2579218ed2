  // FAIR written under saturation

  typedef struct {
    longint t_p;
    longint t_s;
    int unsigned len;
    int unsigned vc;
    int unsigned birth;
  } change_head_t;

  function automatic longint change_window(logic [31:0] value);
    if (value[11:0] == 0 || value[22:16] == 0) return 0;
    return value[22:16] > 64 ? 64 : longint'(value[22:16]);
  endfunction

  function automatic longint change_period(logic [31:0] value);
    if (value[11:0] == 0 || value[22:16] == 0) return 0;
    return longint'(value[11:0]);
  endfunction

  function automatic int unsigned change_epoch(longint cycle);
    return int'((cycle / 16) % 4096);
  endfunction

  // Heads of one source replayed under the rule with the new value arriving in cycle arrival.
  // The first first_new heads are charged with the old PERIOD. Returns the index of the first
  // head whose birth differs, or -1, with the lead that head should have taken. Only heads sent
  // before last are compared.
  function automatic int change_replay(const ref change_head_t heads[$], input longint arrival,
                                       input int unsigned first_new, input logic [31:0] old_value,
                                       input logic [31:0] new_value, input longint last, output longint lead_wrong);
    longint lead;
    longint lead_from;
    longint s;
    longint window;
    longint period;
    longint stamp;
    lead = 0;
    lead_from = 0;
    lead_wrong = 0;
    foreach (heads[i]) begin
      if (heads[i].t_s >= last) return -1;
      s = lead - 16 * (heads[i].t_s - lead_from);
      if (s < 0) s = 0;
      window = change_window(heads[i].t_s >= arrival ? new_value : old_value);
      period = change_period(i < int'(first_new) ? old_value : new_value);
      lead = s + longint'(heads[i].len) * period;
      if (lead > 256 * window) lead = 256 * window;
      lead_from = heads[i].t_s + 1;
      stamp = heads[i].t_p;
      if (heads[i].vc % 2 == 0) stamp = heads[i].t_p + s / 16;
      if (heads[i].birth != change_epoch(stamp)) begin
        lead_wrong = s;
        return i;
      end
    end
    return -1;
  endfunction

  // Leads in epochs of the heads sent from the cycle after the arrival, at most the new
  // window and never below the presentation epoch, the presentation epoch on escape VCs
  function automatic int change_within(const ref change_head_t heads[$], input longint arrival,
                                       input logic [31:0] new_value);
    int unsigned ahead;
    foreach (heads[i]) begin
      if (heads[i].t_s <= arrival) continue;
      ahead = (heads[i].birth + 4096 - change_epoch(heads[i].t_p)) % 4096;
      if (heads[i].vc % 2 == 1 ? ahead != 0 : ahead > change_window(new_value)) return i;
    end
    return -1;
  endfunction

  // Every source saturates with frames of 1 to 4 flits under old_value for 200 cycles, then
  // FAIR is written with new_value. The write arrives at each tile in some cycle from its
  // access phase to 8 cycles after it, and a head that was presented before that cycle and
  // sent from it may have entered the admission stage under either PERIOD. The bench searches
  // both for every source. When WINDOW grows, every head must match the rule exactly. When it
  // shrinks, heads sent before the arrival must match the rule under the old value, and every
  // head sent from the cycle after it must be stamped within the new window.
  task automatic test_fair_change();
    logic [31:0] old_value;
    logic [31:0] new_value;
    phk_tb_apb_request request;
    phk_tb_frame by_flow[int][$];
    phk_tb_frame frame;
    change_head_t heads[MAX_NODES][$];
    change_head_t list[$];
    change_head_t head;
    longint access_end;
    longint arrival;
    longint lead_wrong;
    longint best_lead;
    int node;
    int send_time;
    int vc;
    int birth;
    int src;
    int dest;
    int cls;
    int seq;
    int len;
    int mode;
    int wrong;
    int best_wrong;
    int unsigned first_new_low;
    int unsigned first_new_high;
    int unsigned after;
    int unsigned total;
    longint best_arrival;
    int unsigned best_first_new;
    bit shrink;
    bit found;
    string failures;

    if (!$value$plusargs("old=%h", old_value)) old_value = 32'h0008_0FFF;
    if (!$value$plusargs("new=%h", new_value)) new_value = 32'h0010_0FFF;
    shrink = change_window(new_value) < change_window(old_value);
    fair_phase(old_value);
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].fast = 1;
      env.generators[p].min_flits = 1;
      env.generators[p].max_flits = 4;
      env.auto_frames[p] = 1000000;
    end
    wait_cycles(200);
    request = new(1, REG_FAIR, new_value);
    apb_access(request);
    if (request.slverr) tb_fail("FAIR write answered with PSLVERR");
    env.scoreboard.set_fair(new_value);
    access_end = request.t_end - env.reset_release;
    $display("FAIR %08h, then %08h written with its access phase in tile cycle %0d", old_value, new_value, access_end);
    wait_cycles(800);
    fair_stop();

    // heads on the admission links, with the presentation of their frames
    for (int p = 0; p < env.nodes; p++)
      foreach (env.generators[p].made[i]) begin
        frame = env.generators[p].made[i];
        by_flow[fair_flow(frame.src, frame.dest, frame.cls)].push_back(frame);
      end
    while (phk_admit_head_next(node, send_time, vc, birth, src, dest, cls, seq, len, mode) != 0) begin
      if (node != src || !by_flow.exists(fair_flow(src, dest, cls)) || seq >= by_flow[fair_flow(src, dest, cls)].size())
        tb_fail($sformatf("head from node %0d to %0d class %0d seq %0d matches no frame", src, dest, cls, seq));
      frame = by_flow[fair_flow(src, dest, cls)][seq];
      if (frame.t_present < 0 || int'(frame.flits) != len)
        tb_fail($sformatf("head %0d -> %0d seq %0d does not match %s", src, dest, seq, frame.describe()));
      head.t_p = frame.t_present - env.reset_release;
      if (head.t_p >= 65536) tb_fail("phase longer than the cycle counter");
      head.t_s = head.t_p + ((longint'(send_time) - head.t_p) % 65536 + 65536) % 65536;
      head.len = len;
      head.vc = vc;
      head.birth = birth;
      heads[src].push_back(head);
    end

    failures = "";
    total = 0;
    for (int p = 0; p < env.nodes; p++) begin
      after = 0;
      foreach (heads[p][i]) if (heads[p][i].t_s > access_end + 8) after++;
      total += heads[p].size();
      if (heads[p].size() < 20 || after < 10)
        tb_fail($sformatf("source %0d sent %0d heads, %0d after the write", p, heads[p].size(), after));
      list = heads[p];
      found = 0;
      best_wrong = -1;
      best_lead = 0;
      best_arrival = 0;
      best_first_new = 0;
      for (arrival = access_end; arrival <= access_end + 8 && !found; arrival++) begin
        // heads sent before the arrival take the old PERIOD and heads presented from it the new
        first_new_low = 0;
        first_new_high = heads[p].size();
        foreach (heads[p][i]) begin
          if (heads[p][i].t_s < arrival) first_new_low = i + 1;
          if (heads[p][i].t_p >= arrival && first_new_high == heads[p].size()) first_new_high = i;
        end
        if (first_new_high < first_new_low) first_new_high = first_new_low;
        for (int unsigned first_new = first_new_low; first_new <= first_new_high && !found; first_new++) begin
          wrong = change_replay(list, arrival, first_new, old_value, new_value,
                                shrink ? arrival : longint'(1) << 40, lead_wrong);
          if (wrong < 0 && shrink) wrong = change_within(list, arrival, new_value);
          if (wrong < 0) begin
            found = 1;
            best_arrival = arrival;
            best_first_new = first_new;
          end else if (wrong > best_wrong) begin
            best_wrong = wrong;
            best_lead = lead_wrong;
            best_arrival = arrival;
            best_first_new = first_new;
          end
        end
      end
      if (found) begin
        $display("source %0d: %0d heads, %0d sent after the write, arrival in cycle %0d, first head under the new PERIOD %0d",
                 p, heads[p].size(), after, best_arrival, best_first_new);
        continue;
      end
      head = heads[p][best_wrong];
      $display("source %0d: head %0d of %0d presented %0d, sent %0d, %0d flits, vc %0d, birth %0d against %0d with a lead of %0d (arrival %0d, first new PERIOD %0d)",
               p, best_wrong, heads[p].size(), head.t_p, head.t_s, head.len, head.vc, head.birth,
               change_epoch(head.vc % 2 == 0 ? head.t_p + best_lead / 16 : head.t_p), best_lead, best_arrival,
               best_first_new);
      if (failures == "")
        failures = $sformatf("source %0d: head sent in cycle %0d stamped %0d, no arrival from cycle %0d to %0d gives the rule's birth",
                             p, head.t_s, head.birth, access_end, access_end + 8);
    end
    $display("%0d heads checked", total);
    if (failures != "") tb_fail(failures);
  endtask

  // source fairness rule

  import "DPI-C" function void phk_admit_head_clear();
  import "DPI-C" function int phk_admit_head_next(
    output int node,
    output int send_time,
    output int vc,
    output int birth,
    output int src,
    output int dest,
    output int cls,
    output int seq,
    output int len,
    output int mode
  );

  localparam logic [APB_ADDR_W-1:0] FAIR_REG = 16'h0040;
  localparam logic [31:0] FAIR_RULE_RESET = 32'h0020_0028;

  // Per phase, from the last reset: the lead of every source and the heads checked.
  longint fair_lead[MAX_NODES];
  longint fair_lead_from[MAX_NODES];
  longint fair_heads[MAX_NODES];
  longint fair_adaptive[MAX_NODES];
  longint fair_wrong[MAX_NODES];
  longint fair_lead_max[MAX_NODES];
  longint fair_at_cap[MAX_NODES];
  longint fair_led[MAX_NODES];
  longint fair_send_epoch_differs;
  longint fair_one_cycle_low[MAX_NODES];
  int unsigned fair_period;
  int unsigned fair_window;

  function automatic int unsigned fair_flow(int unsigned src, int unsigned dest, int unsigned cls);
    return (src * MAX_NODES + dest) * NUM_CLASSES + cls;
  endfunction

  // fresh fabric with FAIR written over APB
  task automatic fair_phase(logic [31:0] value);
    for (int p = 0; p < env.nodes; p++) begin
      env.auto_frames[p] = 0;
      env.drivers[p].pending.delete();
    end
    env.request_reset(4);
    do @(posedge clk); while (!env.in_reset);
    wait_reset_done();
    phk_admit_head_clear();
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.generators[p].keep_made = 1;
      env.generators[p].made.delete();
      env.generators[p].exclude_self = 1;
      env.generators[p].full_beats = 1;
      env.generators[p].fixed_class = 1;
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
      fair_lead[p] = 0;
      fair_lead_from[p] = 0;
      fair_heads[p] = 0;
      fair_adaptive[p] = 0;
      fair_wrong[p] = 0;
      fair_lead_max[p] = 0;
      fair_at_cap[p] = 0;
      fair_led[p] = 0;
      fair_one_cycle_low[p] = 0;
    end
    fair_send_epoch_differs = 0;
    env.model.drain_interval = 1;
    apb_write(FAIR_REG, value);
    env.scoreboard.set_fair(value);
    fair_period = (value[22:16] == 0) ? 0 : int'(value[11:0]);
    fair_window = (value[11:0] == 0) ? 0 : ((value[22:16] > 64) ? 64 : int'(value[22:16]));
    wait_cycles(16);
  endtask

  // saturating sources, each frame n flits to any other node
  function automatic void fair_saturate(int unsigned src, int unsigned flits);
    env.generators[src].min_flits = flits;
    env.generators[src].max_flits = flits;
    env.auto_frames[src] = 1000000;
  endfunction

  task automatic fair_stop();
    for (int p = 0; p < env.nodes; p++) env.auto_frames[p] = 0;
    drain();
  endtask

  // Every head reported on the admission links since the phase began, against the rule
  // computed from the frame's presentation, its send cycle and the lead of its source.
  task automatic fair_check_heads(bit print_wrong, ref phk_tb_frame by_flow[int][$],
                                  ref int head_stamp[int]);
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
    int ahead;
    longint gap;
    bit capped;
    longint t_p;
    longint t_s;
    longint lead;
    longint stamp;
    int expected;
    int shown;
    phk_tb_frame frame;

    for (int p = 0; p < env.nodes; p++)
      foreach (env.generators[p].made[i]) begin
        frame = env.generators[p].made[i];
        by_flow[fair_flow(frame.src, frame.dest, frame.cls)].push_back(frame);
      end
    shown = 0;
    while (phk_admit_head_next(node, send_time, vc, birth, src, dest, cls, seq, len, mode) != 0) begin
      if (node != src || !by_flow.exists(fair_flow(src, dest, cls)) ||
          seq >= by_flow[fair_flow(src, dest, cls)].size()) begin
        tb_fail($sformatf("head from node %0d to %0d class %0d seq %0d matches no frame", src, dest,
                          cls, seq));
      end
      frame = by_flow[fair_flow(src, dest, cls)][seq];
      if (frame.t_present < 0 || int'(frame.flits) != len)
        tb_fail($sformatf("head %0d -> %0d seq %0d does not match %s", src, dest, seq, frame.describe()));

      // Cycle numbers of the tile counter. Reset holds it at 0 and the edge that ends reset
      // counts, so the first cycle after reset reads 1.
      t_p = frame.t_present - env.reset_release;
      if (t_p >= 65536) tb_fail("phase longer than the cycle counter");
      t_s = t_p + ((longint'(send_time) - t_p) % 65536 + 65536) % 65536;
      if (t_s / 16 != t_p / 16) fair_send_epoch_differs++;

      // lead of the source, one counter for every packet it sends
      gap = t_s - fair_lead_from[src] + 1;
      capped = fair_window != 0 && fair_lead[src] == 256 * fair_window;
      lead = fair_lead[src] - 16 * (t_s - fair_lead_from[src]);
      if (lead < 0) lead = 0;
      fair_lead[src] = lead + longint'(len) * fair_period;
      if (fair_window != 0 && fair_lead[src] >= 256 * fair_window) begin
        fair_lead[src] = 256 * fair_window;
        fair_at_cap[src]++;
      end
      fair_lead_from[src] = t_s + 1;

      stamp = t_p;
      if (vc % 2 == 0) stamp = t_p + lead / 16;
      expected = int'((stamp / 16) % 4096);
      fair_heads[src]++;
      if (vc % 2 == 0) fair_adaptive[src]++;
      if (vc % 2 == 0 && lead > 0) fair_led[src]++;
      head_stamp[fair_flow(src, dest, cls) * 4096 + seq] = int'(stamp);
      ahead = ((birth - int'((t_p / 16) % 4096)) % 4096 + 4096) % 4096;
      if (ahead < 2048 && ahead > fair_lead_max[src]) fair_lead_max[src] = ahead;
      if (birth != expected) begin
        fair_wrong[src]++;
        if (vc % 2 == 0 && lead >= 16 && birth == int'(((t_p + (lead - 16) / 16) / 16) % 4096))
          fair_one_cycle_low[src]++;
        if (print_wrong && shown++ < 40)
          $display("head %0d -> %0d seq %0d vc %0d mode %0d: presented %0d, sent %0d %0d cycles after the last head (lead then %0s), lead %0d, birth %0d, expected %0d",
                   src, dest, seq, vc, mode, t_p, t_s, gap, capped ? "capped" : "below the cap", lead, birth,
                   expected);
      end
    end
  endtask

  function automatic void fair_report(string label, int unsigned src);
    $display("%s source %0d: %0d heads, %0d adaptive, %0d with a lead, %0d reaching the cap, largest stamp lead %0d epochs, %0d wrong (%0d as with a lead one cycle lower)",
             label, src, fair_heads[src], fair_adaptive[src], fair_led[src], fair_at_cap[src],
             fair_lead_max[src], fair_wrong[src], fair_one_cycle_low[src]);
  endfunction

  // FAIR 0: every source saturates and every head carries its presentation epoch
  task automatic test_fair_off();
    phk_tb_frame by_flow[int][$];
    int head_stamp[int];
    longint total;
    fair_phase(32'h0);
    for (int p = 0; p < env.nodes; p++) fair_saturate(p, 20);
    wait_cycles(8000);
    fair_stop();
    fair_check_heads(1, by_flow, head_stamp);
    total = 0;
    for (int p = 0; p < env.nodes; p++) begin
      fair_report("rule off", p);
      total += fair_heads[p];
      if (fair_wrong[p] != 0) tb_fail($sformatf("source %0d: %0d heads not stamped with their presentation epoch", p, fair_wrong[p]));
    end
    $display("%0d heads, %0d sent in a later epoch than presented", total, fair_send_epoch_differs);
    if (total < 1000 || fair_send_epoch_differs == 0) tb_fail("saturation did not load the admission links");
  endtask

  // One source saturates alone past the window, then another source sends a frame while it
  // still saturates. The lone source's stamps must follow the rule and stop at WINDOW epochs
  // ahead of the present, and the later head must be stamped earlier than the lone source's
  // heads presented before it within the lead.
  task automatic test_fair_saturate_alone();
    phk_tb_frame by_flow[int][$];
    int head_stamp[int];
    phk_tb_frame late_frame;
    int unsigned alone;
    int unsigned other;
    int outranked;
    fair_phase(FAIR_RULE_RESET);
    alone = 0;
    other = 5;
    fair_saturate(alone, 20);
    wait_cycles(20000);
    late_frame = env.generators[other].make_directed(other, 3, 1, 4, KEEP_W);
    env.send(late_frame);
    wait_cycles(2000);
    fair_stop();
    fair_check_heads(1, by_flow, head_stamp);
    fair_report("saturating alone", alone);
    fair_report("later", other);
    if (fair_lead_max[alone] > fair_window)
      tb_fail($sformatf("stamps led the presentation by %0d epochs, window %0d", fair_lead_max[alone], fair_window));
    // heads of 20 flits are at least 20 cycles apart, so the lead falls by at most 20 cycles
    // from the cap before the next head takes it
    if (fair_lead_max[alone] < fair_window - 2 || fair_at_cap[alone] == 0)
      tb_fail($sformatf("the stamp lead reached %0d epochs, window %0d", fair_lead_max[alone], fair_window));

    // heads of the lone source presented before the later one and ranked below it
    outranked = 0;
    foreach (env.generators[alone].made[i]) begin
      phk_tb_frame frame = env.generators[alone].made[i];
      int key;
      if (frame.t_present < 0 || frame.t_present >= late_frame.t_present) continue;
      key = fair_flow(frame.src, frame.dest, frame.cls);
      foreach (by_flow[key][seq])
        if (by_flow[key][seq] == frame && head_stamp.exists(key * 4096 + seq) &&
            head_stamp[key * 4096 + seq] / 16 > (late_frame.t_present - env.reset_release) / 16)
          outranked++;
    end
    $display("%0d heads of source %0d presented before the later head rank below it", outranked, alone);
    if (outranked == 0) tb_fail("no head of the saturating source ranks below the later head");
    if (fair_wrong[alone] != 0 || fair_wrong[other] != 0) tb_fail("heads stamped against the rule");
  endtask

  // One source sends a 4-flit frame every 200 cycles while every other source saturates,
  // first with the rule on and then with FAIR 0.
  task automatic test_fair_below_share();
    int unsigned light;
    string wrong_stamps;
    real mean_latency[2];
    longint worst_latency[2];
    light = 5;
    wrong_stamps = "";
    foreach (mean_latency[phase]) begin
      phk_tb_frame by_flow[int][$];
      int head_stamp[int];
      phk_tb_frame light_frames[$];
      longint start;
      fair_phase(phase == 0 ? FAIR_RULE_RESET : 32'h0);
      for (int p = 0; p < env.nodes; p++) if (p != light) fair_saturate(p, 20);
      start = env.now;
      while (env.now - start < 12000) begin
        phk_tb_frame frame;
        int unsigned dest;
        dest = $urandom_range(env.nodes - 2);
        if (dest >= light) dest++;
        frame = env.generators[light].make_directed(light, dest, 1, 4, KEEP_W);
        env.send(frame);
        light_frames.push_back(frame);
        wait_cycles(200);
      end
      fair_stop();
      fair_check_heads(1, by_flow, head_stamp);
      for (int p = 0; p < env.nodes; p++) if (p != light) fair_report(phase == 0 ? "rule on" : "rule off", p);
      fair_report(phase == 0 ? "rule on" : "rule off", light);
      for (int p = 0; p < env.nodes; p++)
        if (fair_wrong[p] != 0 && wrong_stamps == "")
          wrong_stamps = $sformatf("source %0d: %0d heads stamped against the rule", p, fair_wrong[p]);
      if (fair_wrong[light] != 0) tb_fail($sformatf("%0d heads of the light source not stamped with their presentation epoch", fair_wrong[light]));
      if (fair_led[light] != 0) tb_fail("the light source sent a head with a lead");
      mean_latency[phase] = 0.0;
      worst_latency[phase] = 0;
      foreach (light_frames[i]) begin
        if (light_frames[i].t_first_out < 0) tb_fail($sformatf("%s not delivered", light_frames[i].describe()));
        mean_latency[phase] += real'(light_frames[i].t_first_out - light_frames[i].t_first_in);
        if (light_frames[i].t_first_out - light_frames[i].t_first_in > worst_latency[phase])
          worst_latency[phase] = light_frames[i].t_first_out - light_frames[i].t_first_in;
      end
      mean_latency[phase] /= real'(light_frames.size());
      $display("%s: %0d frames of source %0d, latency mean %.1f worst %0d cycles", phase == 0 ? "rule on" : "rule off",
               light_frames.size(), light, mean_latency[phase], worst_latency[phase]);
    end
    if (mean_latency[0] > mean_latency[1] + 16.0)
      tb_fail($sformatf("mean latency of the light source %.1f with the rule on, %.1f with it off",
                        mean_latency[0], mean_latency[1]));
    if (wrong_stamps != "") tb_fail(wrong_stamps);
  endtask

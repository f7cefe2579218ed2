  // Directed test of the fence at the source. Both copies of one table word are damaged by
  // arming a fault in each copy for the same write.
  typedef struct {
    int unsigned dest;
    int unsigned cls;
    int unsigned seq;
    mode_e       mode;
  } sent_head_t;

  sent_head_t  fence_sent    [$];
  err_evt_t    fence_events  [$];
  int unsigned fence_event_times [$];
  int unsigned fence_credits [$];
  int unsigned fence_drops;
  int unsigned fence_uncorrected;

  // credits of one vc held back until released in a chosen cycle
  int          held_vc = -1;
  int unsigned held_credits [$];
  longint      held_release_at = -1;

  // link and counter monitor, credits returned one per cycle
  always @(posedge clk) begin
    if ((test_name == "fence" || test_name == "fence_pair" || test_name == "drain"
         || test_name == "idle_period" || test_name == "escape_stall") && rst_n) begin
      if (link.valid && int'(link.vc) == held_vc) begin
        held_credits.push_back(int'(link.vc));
      end else if (link.valid) begin
        fence_credits.push_back(int'(link.vc));
      end
      if (link.valid) begin
        if (link_ctrl.ftype[0]) begin
          fence_sent.push_back('{int'(link_hdr.dest), int'(link_hdr.cls), int'(link_hdr.seq),
                                 link_hdr.mode});
        end
      end
      if (stat.err.valid) begin
        fence_events.push_back(stat.err);
        fence_event_times.push_back(int'(now));
      end
      fence_drops += int'(stat.inc[CNT_RX_DROPS]);
      fence_uncorrected += int'(stat.inc[CNT_ECC_UNCORRECTED]);
    end
  end

  always @(negedge clk) begin
    if (test_name == "fence" || test_name == "fence_pair" || test_name == "drain"
        || test_name == "idle_period" || test_name == "escape_stall") begin
      link.credit_valid = 1'b0;
      if (rst_n && held_credits.size() != 0 && held_release_at == longint'(now)) begin
        link.credit_valid = 1'b1;
        link.credit_vc = VC_W'(held_credits.pop_front());
      end else if (rst_n && fence_credits.size() != 0) begin
        link.credit_valid = 1'b1;
        link.credit_vc = VC_W'(fence_credits.pop_front());
      end
    end
  end

  task automatic fence_frame(int unsigned dest, int unsigned cls, int unsigned len);
    for (int unsigned index = 0; index < len; index++) begin
      inject_flit_t flit;
      flit = '0;
      flit.ctrl.ftype = flit_type_e'({index == len - 1, index == 0});
      if (index == 0) begin
        flit.hdr.dest = NODE_W'(dest);
        flit.hdr.src  = NODE_W'(NODE_ID);
        flit.hdr.cls  = CLASS_W'(cls);
        flit.hdr.len  = LEN_W'(len);
      end
      flit.birth   = TIME_W'(now);
      flit.payload = random_payload();
      inject.valid = 1'b1;
      inject.flit  = flit;
      #1;
      while (!inject.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
    end
    inject.valid = 1'b0;
  endtask

  task automatic fence_ack(int unsigned acker, int unsigned cls, mode_e mode, ack_kind_e kind);
    ack.valid = 1'b1;
    ack.msg = '{dest: NODE_W'(NODE_ID), acker: NODE_W'(acker), cls: CLASS_W'(cls), mode: mode,
                kind: kind};
    @(negedge clk);
    ack.valid = 1'b0;
    ack.msg = '0;
    repeat (4) @(negedge clk);
  endtask

  task automatic fence_damage(string ram);
    int code_w;
    code_w = (ram == "u_sent_head" || ram == "u_sent_ack") ? SENT_CODE_W : COUNTS_CODE_W;
    for (int copy = 0; copy < 2; copy++) begin
      int flip_a;
      int flip_b;
      flip_a = $urandom_range(code_w - 1);
      do flip_b = $urandom_range(code_w - 1); while (flip_b == flip_a);
      if (phk_fault_add($sformatf("u_dut.%s.gen_copy[%0d].u_ram", ram, copy), 0, 0, 0, flip_a,
                        flip_b) < 0) begin
        fail("no free fault slot");
      end
    end
  endtask

  task automatic fence_reset(int unsigned dest, int unsigned cls);
    flow_reset_drive = '{valid: 1'b1, src: NODE_W'(NODE_ID), dest: NODE_W'(dest),
                         cls: CLASS_W'(cls), fence: 1'b0};
    @(negedge clk);
    flow_reset_drive = '0;
    repeat (4) @(negedge clk);
  endtask

  // the fence command of a FLOW_FENCE write keeps the reset bit low
  task automatic fence_stop(int unsigned src, int unsigned dest, int unsigned cls);
    flow_reset_drive = '{valid: 1'b0, src: NODE_W'(src), dest: NODE_W'(dest),
                         cls: CLASS_W'(cls), fence: 1'b1};
    @(negedge clk);
    flow_reset_drive = '0;
    repeat (4) @(negedge clk);
  endtask

  // every flow goes idle, so that the next packet of a flow with nothing outstanding is open
  task automatic fence_idle();
    repeat (2 * IDLE_PERIOD) @(negedge clk);
  endtask

  task automatic expect_head(int unsigned dest, int unsigned cls, int unsigned seq, mode_e mode);
    sent_head_t head;
    repeat (8) @(negedge clk);
    if (fence_sent.size() == 0) fail($sformatf("no head sent for flow %0d/%0d", dest, cls));
    head = fence_sent.pop_front();
    if (head.dest != dest || head.cls != cls || head.seq != seq || head.mode != mode) begin
      fail($sformatf("head %0d/%0d seq %0d mode %s sent, expected %0d/%0d seq %0d mode %s",
                     head.dest, head.cls, head.seq, head.mode.name(), dest, cls, seq,
                     mode.name()));
    end
  endtask

  task automatic expect_event(err_kind_e kind, logic [DETAIL_W-1:0] detail);
    err_evt_t event_seen;
    repeat (8) @(negedge clk);
    if (fence_events.size() == 0) fail($sformatf("no %s event", kind.name()));
    event_seen = fence_events.pop_front();
    void'(fence_event_times.pop_front());
    if (event_seen.kind != kind || event_seen.detail != detail) begin
      fail($sformatf("%s event with detail %h, expected %s with %h", event_seen.kind.name(),
                     event_seen.detail, kind.name(), detail));
    end
  endtask

  task automatic expect_quiet(string step);
    repeat (8) @(negedge clk);
    if (fence_sent.size() != 0) fail($sformatf("%s: head of %0d/%0d seq %0d sent", step,
                                               fence_sent[0].dest, fence_sent[0].cls,
                                               fence_sent[0].seq));
    if (fence_events.size() != 0) begin
      fail($sformatf("%s: %s event with detail %h", step, fence_events[0].kind.name(),
                     fence_events[0].detail));
    end
  endtask

  initial begin
    if (test_name == "fence") begin
      inject.valid = 1'b0;
      inject.flit = '0;
      ack.valid = 1'b0;
      ack.msg = '0;
      link.credit_valid = 1'b0;
      link.credit_vc = '0;
      fence_drops = 0;
      fence_uncorrected = 0;
      wait (rst_n);
      repeat (3) @(negedge clk);

      // flow 9/1 fenced by a head read of the sent table
      fence_frame(9, 1, 2);
      expect_head(9, 1, 0, MODE_OPEN);
      fence_ack(9, 1, MODE_OPEN, ACK_SEQUENCED);
      fence_damage("u_sent_head");
      fence_idle();
      fence_frame(9, 1, 1);
      expect_head(9, 1, 1, MODE_OPEN);
      repeat (6) @(negedge clk);
      fence_frame(9, 1, 3);
      expect_event(ERR_FLOW_FENCED, 16'h0918);
      expect_quiet("frame that found the lost word");
      fence_frame(9, 1, 2);
      expect_event(ERR_FLOW_FENCED, 16'h0910);
      expect_quiet("later frame of the fenced flow");

      // acknowledgements of the fenced flow are absorbed, an unexpected one included
      fence_ack(9, 1, MODE_OPEN, ACK_SEQUENCED);
      fence_ack(9, 1, MODE_ORDERED, ACK_SEQUENCED);
      expect_quiet("acknowledgements of the fenced flow");

      // another flow to the same class keeps its numbers and modes
      fence_frame(3, 1, 4);
      expect_head(3, 1, 0, MODE_OPEN);
      fence_frame(3, 1, 2);
      expect_head(3, 1, 1, MODE_RESERVED);
      fence_ack(3, 1, MODE_OPEN, ACK_SEQUENCED);
      fence_ack(3, 1, MODE_RESERVED, ACK_BOTH);
      expect_quiet("acknowledgements of the other flow");

      // the reset restarts the fenced flow at number 0
      fence_reset(9, 1);
      fence_idle();
      fence_frame(9, 1, 2);
      expect_head(9, 1, 0, MODE_OPEN);
      fence_ack(9, 1, MODE_OPEN, ACK_SEQUENCED);
      fence_idle();
      fence_frame(9, 1, 1);
      expect_head(9, 1, 1, MODE_OPEN);
      fence_ack(9, 1, MODE_OPEN, ACK_SEQUENCED);
      expect_quiet("reset flow");

      // flow 12/2 fenced by an acknowledgement read while a head of it waits
      fence_frame(12, 2, 1);
      expect_head(12, 2, 0, MODE_OPEN);
      fence_damage("u_acked_ack");
      fence_ack(12, 2, MODE_OPEN, ACK_SEQUENCED);
      fence_idle();
      fence_frame(12, 2, 2);
      expect_head(12, 2, 1, MODE_OPEN);
      fence_frame(12, 2, 1);
      expect_head(12, 2, 2, MODE_RESERVED);
      fork
        fence_frame(12, 2, 3);
        begin
          repeat (30) @(negedge clk);
          if (!inject.valid || inject.ready) fail("third head of 12/2 did not wait");
          fence_ack(12, 2, MODE_OPEN, ACK_SEQUENCED);
        end
      join
      expect_event(ERR_FLOW_FENCED, 16'h0C29);
      expect_event(ERR_FLOW_FENCED, 16'h0C20);
      expect_quiet("waiting head of the fenced flow");

      // the release of the fenced flow still frees the reservation at its destination
      fence_ack(12, 2, MODE_RESERVED, ACK_BOTH);
      expect_event(ERR_ECC_DOUBLE, 16'h0039);
      fence_frame(12, 3, 1);
      expect_head(12, 3, 0, MODE_OPEN);
      fence_frame(12, 3, 1);
      expect_head(12, 3, 1, MODE_RESERVED);
      fence_ack(12, 3, MODE_OPEN, ACK_SEQUENCED);
      fence_ack(12, 3, MODE_RESERVED, ACK_BOTH);
      fence_idle();
      fence_reset(12, 2);
      fence_frame(12, 2, 1);
      expect_head(12, 2, 0, MODE_OPEN);
      fence_ack(12, 2, MODE_OPEN, ACK_SEQUENCED);
      expect_quiet("end");

      if (fence_drops != 3) fail($sformatf("RX_DROPS counted %0d frames, expected 3", fence_drops));
      if (fence_uncorrected != 4) begin
        fail($sformatf("ECC_UNCORRECTED counted %0d reads, expected 4", fence_uncorrected));
      end
      $display("fence test: 3 frames dropped, 4 lost reads counted, events as expected");
      $display("TEST PASSED");
      $finish;
    end
  end

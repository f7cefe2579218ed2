`timescale 1ns / 10ps

module tb_gate;

  localparam int MESH = 4;
  localparam int NODES = MESH * MESH;
  localparam int DATA_W = 256;
  localparam int KEEP_W = 32;
  localparam int S_TUSER_W = 25;
  localparam int M_TUSER_W = 12;
  localparam int FRAMES = 6;
  localparam int MAX_BEATS = 4;
  localparam int TIMEOUT = 3000;
  localparam int DRAIN_CYCLES = 100;
  localparam int WATCH_CYCLES = 64;
  // reset registers between rst_n and the units, one in the fabric and one at each unit
  localparam int RESET_STAGES = 2;

  logic                       clk;
  logic                       rst_n;
  logic [          NODES-1:0] s_axis_tvalid;
  logic [          NODES-1:0] s_axis_tready;
  logic [   NODES*DATA_W-1:0] s_axis_tdata;
  logic [   NODES*KEEP_W-1:0] s_axis_tkeep;
  logic [          NODES-1:0] s_axis_tlast;
  logic [NODES*S_TUSER_W-1:0] s_axis_tuser;
  logic [          NODES-1:0] m_axis_tvalid;
  logic [          NODES-1:0] m_axis_tready;
  logic [   NODES*DATA_W-1:0] m_axis_tdata;
  logic [   NODES*KEEP_W-1:0] m_axis_tkeep;
  logic [          NODES-1:0] m_axis_tlast;
  logic [NODES*M_TUSER_W-1:0] m_axis_tuser;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [               15:0] paddr;
  logic [               31:0] pwdata;
  logic [                3:0] pstrb;
  logic [               31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;

  phk_fabric dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // frames, each destination fed by one source so its frames arrive in list order
  int frame_src   [FRAMES] = '{0, 5, 15, 0, 3, 9};
  int frame_dest  [FRAMES] = '{15, 10, 0, 15, 12, 6};
  int frame_class [FRAMES] = '{0, 1, 2, 0, 3, 1};
  int frame_length[FRAMES] = '{80, 17, 64, 40, 100, 32};

  function automatic int beats_of(int frame);
    return (frame_length[frame] + KEEP_W - 1) / KEEP_W;
  endfunction

  function automatic logic [DATA_W-1:0] beat_data(int frame, int beat);
    logic [DATA_W-1:0] data;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      data[8*lane+:8] = (beat * KEEP_W + lane < frame_length[frame]) ?
          8'(frame * 61 + beat * 17 + lane * 3 + 1) : 8'h00;
    end
    return data;
  endfunction

  function automatic logic [KEEP_W-1:0] beat_keep(int frame, int beat);
    int bytes;
    bytes = frame_length[frame] - beat * KEEP_W;
    return (bytes >= KEEP_W) ? '1 : KEEP_W'((64'd1 << bytes) - 1);
  endfunction

  string test;
  int reset_cycles;
  int cycle;
  int errors;
  int send_frame[NODES];
  int send_beat[NODES];
  int recv_frame[NODES];
  int recv_beat[NODES];
  int delivered;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic int next_frame_from(int node, int after);
    for (int frame = after + 1; frame < FRAMES; frame++) begin
      if (frame_src[frame] == node) return frame;
    end
    return -1;
  endfunction

  function automatic int next_frame_to(int node, int after);
    for (int frame = after + 1; frame < FRAMES; frame++) begin
      if (frame_dest[frame] == node) return frame;
    end
    return -1;
  endfunction

  task automatic drive_sources();
    for (int node = 0; node < NODES; node++) begin
      int frame;
      frame = send_frame[node];
      s_axis_tvalid[node] = (test == "smoke") && frame >= 0;
      s_axis_tdata[node*DATA_W+:DATA_W] = '0;
      s_axis_tkeep[node*KEEP_W+:KEEP_W] = '0;
      s_axis_tlast[node] = 1'b0;
      s_axis_tuser[node*S_TUSER_W+:S_TUSER_W] = '0;
      if (frame >= 0) begin
        s_axis_tdata[node*DATA_W+:DATA_W] = beat_data(frame, send_beat[node]);
        s_axis_tkeep[node*KEEP_W+:KEEP_W] = beat_keep(frame, send_beat[node]);
        s_axis_tlast[node] = send_beat[node] == beats_of(frame) - 1;
        s_axis_tuser[node*S_TUSER_W+:S_TUSER_W] = {
          14'(frame_length[frame]), 3'(frame_class[frame]), 8'(frame_dest[frame])
        };
      end
    end
  endtask

  // every control output must be known from the first cycle after reset
  task automatic check_known();
    if ((^{s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq}) === 1'bx) begin
      $display(
          "cycle %0d: control output unknown: tready %b tvalid %b tlast %b pready %b pslverr %b irq %b",
          cycle, s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq);
      errors++;
    end
  endtask

  task automatic check_beat(int node);
    int frame;
    logic [M_TUSER_W-1:0] user;
    frame = recv_frame[node];
    user  = m_axis_tuser[node*M_TUSER_W+:M_TUSER_W];
    if (frame < 0) begin
      $display("cycle %0d: node %0d delivered an unexpected beat", cycle, node);
      errors++;
      return;
    end
    if (m_axis_tdata[node*DATA_W+:DATA_W] !== beat_data(
            frame, recv_beat[node]
        ) || m_axis_tkeep[node*KEEP_W+:KEEP_W] !== beat_keep(
            frame, recv_beat[node]
        ) || m_axis_tlast[node] !== (recv_beat[node] == beats_of(
            frame
        ) - 1) || user !== {1'b0, 3'(frame_class[frame]), 8'(frame_src[frame])}) begin
      $display("cycle %0d: node %0d frame %0d beat %0d differs (tuser %h)", cycle, node, frame,
               recv_beat[node], user);
      errors++;
    end
    if (recv_beat[node] == beats_of(frame) - 1) begin
      recv_frame[node] = next_frame_to(node, frame);
      recv_beat[node]  = 0;
      delivered++;
    end else begin
      recv_beat[node]++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "reset";
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    errors = 0;
    delivered = 0;
    for (int node = 0; node < NODES; node++) begin
      send_frame[node] = next_frame_from(node, -1);
      send_beat[node]  = 0;
      recv_frame[node] = next_frame_to(node, -1);
      recv_beat[node]  = 0;
    end

    // inputs are known from time zero, every register and RAM word starts at X
    rst_n = 1'b0;
    m_axis_tready = '1;
    {psel, penable, pwrite, paddr, pwdata, pstrb} = '0;
    s_axis_tvalid = '0;
    drive_sources();
    s_axis_tvalid = '0;

    repeat (reset_cycles) @(posedge clk);
    #1 rst_n = 1'b1;

    // the first cycle after reset begins RESET_STAGES - 1 edges after rst_n is sampled high
    repeat (RESET_STAGES) @(posedge clk);
    #1;
    drive_sources();

    // sample at the falling edge, where every output has settled
    for (cycle = 1; cycle <= TIMEOUT; cycle++) begin
      logic [NODES-1:0] accepted;
      @(negedge clk);
      check_known();
      accepted = s_axis_tvalid & s_axis_tready;
      for (int node = 0; node < NODES; node++) begin
        if (m_axis_tvalid[node] === 1'b1) check_beat(node);
      end

      @(posedge clk);
      #1;
      for (int node = 0; node < NODES; node++) begin
        if (accepted[node]) begin
          if (s_axis_tlast[node]) begin
            send_frame[node] = next_frame_from(node, send_frame[node]);
            send_beat[node]  = 0;
          end else begin
            send_beat[node]++;
          end
        end
      end
      drive_sources();
      if (test == "reset" && cycle == WATCH_CYCLES) break;
      if (test == "smoke" && delivered == FRAMES) break;
      if (errors > 10) break;
    end

    if (test == "smoke" && delivered != FRAMES) begin
      $display("%0d of %0d frames delivered in %0d cycles", delivered, FRAMES, cycle);
      errors++;
    end

    // nothing more may leave the fabric
    if (test == "smoke") begin
      repeat (DRAIN_CYCLES) begin
        @(negedge clk);
        for (int node = 0; node < NODES; node++) begin
          if (m_axis_tvalid[node] === 1'b1) check_beat(node);
        end
      end
    end
    $display("gate %s: %s, %0d errors, %0d cycles after reset", test, errors ? "FAIL" : "PASS",
             errors, cycle);
    $finish;
  end

endmodule

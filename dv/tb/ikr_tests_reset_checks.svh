// Register file fields across an asynchronous presetn

// verilator lint_off UNUSEDSIGNAL
class ikr_tests_reset_checks extends ikr_tests_bifurcation;
  localparam int unsigned PeriodPs = 2500;

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // presetn released between edges, then an APB read with its setup phase in the first cycle
  // after the release. Edges counts the rising edges from the release to the read's completion.
  task release_and_read(int unsigned rise_ps, bit [15:0] address, output bit [31:0] value,
                        output bit slverr, output int unsigned edges);
    realtime before_release;
    @(posedge env.pipe_vif[0].clk);
    before_release = $realtime;
    #(rise_ps * 1ps);
    ikr_hold_presetn = 0;
    env.apb.read(address, value, slverr);
    edges = int'(($realtime - before_release) / (PeriodPs * 1ps));
  endtask

  // The Registers chapter lets pready rise at the third edge after the release at the earliest,
  // and at the fourth when the release lands close to an edge. The driver sees it one edge later.
  function void check_first_access(string label, int unsigned edges, bit slverr, bit [31:0] value,
                                   bit [8:0] expected);
    $display("%s: read completed %0d edges after the release", label, edges);
    if (edges < 4 || edges > 5)
      error($sformatf("%s: first APB access completed %0d edges after the release", label, edges));
    if (slverr || value[8:0] != expected)
      error($sformatf(
            "%s: PORT_MODE of port 0 in the first cycle after presetn: %08h, PSLVERR %0d",
            label,
            value,
            slverr
            ));
  endfunction

  // Every link keeps its mode and its training, with ENABLE clear and the windows empty
  task check_presetn_effects(string label);
    bit [31:0] value;
    bit [2:0] state;
    bit up;
    ikr_host_request refused[$];
    check_modes(label);
    for (int t = 0; t < LinkTargetCount; t++) begin
      read_link(t, ikr_env::PortControl, value);
      if (value[0]) error($sformatf("%s: link %0d ENABLE survived presetn", label, t));
      if (!trained(t)) continue;
      link_state_of(t, state, up);
      if (!up || state != 3'd3)
        error($sformatf("%s: link %0d left L0 on presetn, state %0d", label, t, state));
      refused.push_back(raw_write(mmio_region(t, WriteRegion), 64, link_id(t)));
      refused.push_back(raw_read(mmio_region(t, ReadRegion), 64, link_id(t)));
    end
    refused.push_back(raw_read(ikr_env::ConfigBaseB + 64'h0010_0000, 4, 8'h35, 3'd2));
    wait_requests(refused, 4000);
    foreach (refused[i]) expect_resp(label, refused[i], AxiRespDecerr);
  endtask

  // presetn falls and rises between clock edges under host traffic, with port 0 bifurcated and
  // port 1 at x8
  task reset_presetn_between_edges();
    bit ok;
    bit slverr;
    bit [31:0] value;
    int unsigned edges;
    int unsigned fall_ps;
    int unsigned rise_ps;
    bif_start(ok);
    if (!ok) return;
    backpressure();
    start_links();
    env.wait_cycles(3000);

    stop_dma();
    for (int round = 0; round < 3; round++) begin
      fall_ps = $urandom_range(PeriodPs - 100, 100);
      rise_ps = $urandom_range(PeriodPs - 100, 100);
      $display("presetn falls %0d ps and rises %0d ps after an edge", fall_ps, rise_ps);
      @(posedge env.pipe_vif[0].clk);
      #(fall_ps * 1ps);
      ikr_hold_presetn = 1;
      env.wait_cycles($urandom_range(12, 3));
      release_and_read(rise_ps, env.port_register(0, ikr_env::PortMode), value, slverr, edges);
      check_first_access("between edges", edges, slverr, value, 9'h003);
      check_presetn_effects("between edges");
      fork
        hold_mode(0, 1000);
        hold_mode(1, 1000);
      join
    end

    resume_after_presetn('0);
    env.wait_cycles(4000);
    finish_links(trained_links());
  endtask

  // presetn falls a little before the closing edge of the mode command pulse to bifurcate port 0,
  // with port 1's host traffic running. The pulse is whole, so port 0 bifurcates with its port
  // reset and both x4 links train with their restarted partners.
  task reset_presetn_command_pulse();
    bit ok;
    bit slverr;
    bit [31:0] value;
    int unsigned edges;
    int unsigned early_ps;
    bif_start(ok, ModeX8, ModeX8, BoardX8, BoardX8);
    if (!ok) return;
    backpressure();
    start_links();
    env.wait_cycles(2000);

    quiesce_port(0, ok);
    check_link_set(4'b0001);
    env.disable_port(0, UpPolls, ok);
    if (!ok) error("port 0 links did not reach disabled");
    stop_dma();
    env.set_board(0, BoardTwoX4);
    board_kind[0] = BoardTwoX4;

    // The write returns at the edge that opens the command pulse
    early_ps = $urandom_range(300, 20);
    $display("presetn falls %0d ps before the closing edge of the command pulse", early_ps);
    env.write_register(env.port_register(0, ikr_env::PortMode),
                       ikr_env::ModeCommand | ModeRefused | 32'(ModeBifurcated));
    #((PeriodPs - early_ps) * 1ps);
    ikr_hold_presetn = 1;
    env.wait_cycles(8);
    release_and_read($urandom_range(PeriodPs - 100, 100), env.port_register(0, ikr_env::PortMode),
                     value, slverr, edges);
    mode_of[0] = ModeBifurcated;
    check_first_access("command pulse", edges, slverr, value, 9'h003);
    hold_mode(0, 2000);
    check_modes("command pulse");

    resume_after_presetn(4'b0100);
    env.wait_cycles(3000);
    finish_links(trained_links());
  endtask

  // Only this class's tests, because the caller has already offered the name to the others
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "reset_presetn_between_edges": reset_presetn_between_edges();
      "reset_presetn_command_pulse": reset_presetn_command_pulse();
      default: found = 0;
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL

// Host bridge, completion and link B interrupt checks

// Interrupt outputs of the design, copied at the testbench top
logic [LinkTargetCount-1:0] ikr_irq;

// verilator lint_off UNUSEDSIGNAL
class ikr_tests_host_checks extends ikr_tests_bifurcation;
  localparam bit [AddrWidth-1:0] StrobeRegion = 64'h0010_0000;
  localparam bit [AddrWidth-1:0] SmallReadRegion = 64'h0006_0000;
  localparam int unsigned StrobeWrites = 64;
  localparam int unsigned DeliveryCycles = 3000;
  localparam int unsigned AnswerCycles = 4000;
  localparam int unsigned StatusPolls = 64;
  localparam int unsigned IrqTailCycles = 40;
  localparam bit [15:0] PortErrorMask = 16'h028;
  localparam bit [31:0] MaskReset = 32'h0000_F800;
  localparam bit [31:0] StatusClearAll = 32'h0001_FFFF;
  localparam int unsigned ErrUnexpectedBit = 1;
  localparam int unsigned ErrLengthBit = 2;
  localparam int unsigned ErrMalformedBit = 0;
  localparam bit [TagWidth-1:0] StrayTag = 8'h5A;

  // irq per cycle around a traced APB write, and the index of its access phase
  logic [LinkTargetCount-1:0] irq_trace[$];
  int access_index;

  function new(ikr_env environment);
    super.new(environment);
  endfunction

  // Both ports unbifurcated at x8, no scoreboard
  task bring_up_plain(output bit ok);
    bit [31:0] id;
    bit slverr;
    env.apb.read(ikr_env::RegId, id, slverr);
    if (slverr || id != 32'h494B_0100) begin
      error($sformatf("ID register reads %08h with PSLVERR %0d", id, slverr));
      ok = 0;
      return;
    end
    env.configure();
    env.wait_link_up(UpPolls, ok);
    if (!ok) begin
      error("links did not reach L0");
      return;
    end
    if (env.partner[0].width() != 8)
      error($sformatf("port 0 trained at x%0d, expected x8", env.partner[0].width()));
  endtask

  task check_not_contained(string label, int p, bit [31:0] status_expected = 0);
    bit [31:0] value;
    env.read_register(env.port_register(p, ikr_env::PortLinkStatus), value);
    if ((value & StatusContained) != 0) error($sformatf("%s: port %0d is contained", label, p));
    env.read_register(env.port_register(p, ikr_env::PortErrorStatus), value);
    if (value != status_expected)
      error($sformatf(
            "%s: port %0d ERROR_STATUS %08h, expected %08h", label, p, value, status_expected));
  endtask

  // ---------------------------------------------------------------------------
  // MWr byte enables
  // ---------------------------------------------------------------------------
  // Random enables per DW: whole, empty or any nonzero nibble, so runs have gaps and ragged ends
  function void random_strobes(bit [AddrWidth-1:0] address, int unsigned bytes,
                               ref bit [BeatBytes-1:0] strobe[$]);
    bit [AddrWidth-1:0] first = address & ~AddrWidth'(3);
    bit [AddrWidth-1:0] last = address + AddrWidth'(bytes) - 1;
    int unsigned beats = int'((last >> 6) - (address >> 6)) + 1;
    strobe.delete();
    for (int unsigned b = 0; b < beats; b++) strobe.push_back('0);
    for (bit [AddrWidth-1:0] dword = first; dword <= last; dword += 4) begin
      int unsigned draw = $urandom_range(99);
      int unsigned beat = int'((dword >> 6) - (address >> 6));
      bit [3:0] enables;
      if (draw < 50) enables = 4'hF;
      else if (draw < 65) enables = 4'h0;
      else enables = 4'($urandom_range(15, 1));
      strobe[beat][6'(dword)+:4] = enables;
    end
  endfunction

  // One host write with a strobe mask; the bytes it must write go into the model
  function ikr_axi_transfer masked_write(bit [AddrWidth-1:0] address, int unsigned bytes,
                                         bit [BeatBytes-1:0] strobe[$],
                                         ref bit [7:0] model[bit [AddrWidth-1:0]]);
    ikr_bytes_t data = random_bytes(bytes);
    ikr_axi_transfer transfer = env.host.write(address, data, 8'h21);
    transfer.strobe_mask = strobe;
    for (int unsigned k = 0; k < bytes; k++) begin
      bit [AddrWidth-1:0] byte_address = address + AddrWidth'(k);
      int unsigned beat = int'((byte_address >> 6) - (address >> 6));
      if (beat < strobe.size() && !strobe[beat][6'(byte_address)]) continue;
      model[byte_address] = data[k];
    end
    return transfer;
  endfunction

  // Every MWr since index first meets M7, and together they write exactly the model's bytes
  function void check_mwrs(string label, int unsigned first, bit [7:0] model[bit [AddrWidth-1:0]]);
    int unsigned written[bit [AddrWidth-1:0]];
    int unsigned mwrs;
    ikr_link_partner partner = env.partner[0];
    for (int unsigned i = first; i < partner.received.size(); i++) begin
      ikr_tlp tlp = partner.received[i];
      if (tlp.kind != KindMemWrite) continue;
      mwrs++;
      if (!ikr_link_partner::byte_enables_legal(tlp))
        error($sformatf("%s: MWr breaks rule M7: %s", label, tlp.describe()));
      if (tlp.address[1:0] != 0 || int'(tlp.address[11:2]) + int'(tlp.length) > 1024)
        error($sformatf("%s: MWr address or length out of rule: %s", label, tlp.describe()));
      for (int k = 0; k < 4 * int'(tlp.length); k++) begin
        bit [AddrWidth-1:0] address;
        if (!ikr_completer::byte_enabled(tlp, k)) continue;
        address = tlp.address + AddrWidth'(k);
        if (!written.exists(address)) written[address] = 0;
        written[address]++;
        if (!model.exists(address))
          error($sformatf(
                "%s: byte %016h written without its strobe by %s", label, address, tlp.describe()));
        else if (tlp.payload[k] != model[address])
          error($sformatf(
                "%s: byte %016h is %02h, the host wrote %02h",
                label,
                address,
                tlp.payload[k],
                model[address]
                ));
      end
    end
    foreach (model[address]) begin
      if (!written.exists(address))
        error($sformatf("%s: strobed byte %016h never written", label, address));
      else if (written[address] != 1)
        error($sformatf("%s: byte %016h written %0d times", label, address, written[address]));
    end
    $display("%s: %0d MWr, %0d bytes strobed", label, mwrs, model.num());
  endfunction

  task check_writes_done(string label, ikr_axi_transfer transfers[$]);
    bit ok;
    env.wait_host_idle(200000, ok);
    if (!ok) error($sformatf("%s: %0d host writes without B", label, env.host.outstanding));
    foreach (transfers[i])
      if (transfers[i].done && transfers[i].resp != AxiRespOkay)
        error($sformatf(
              "%s: write to %016h answered %0d", label, transfers[i].address, transfers[i].resp));
    env.wait_cycles(DeliveryCycles);
  endtask

  // Rule M7 on MWrs made from sparse strobes, the two cases of the TLP chapter first
  task host_mwr_byte_enables();
    bit ok;
    int unsigned first;
    bit [7:0] model[bit [AddrWidth-1:0]];
    bit [BeatBytes-1:0] strobe[$];
    ikr_axi_transfer transfers[$];
    bit [AddrWidth-1:0] base = ikr_env::MmioBase[0];
    bring_up_plain(ok);
    if (!ok) return;

    // Bytes 3 to 7 and 9, then bytes 0, 1 and 4 to 11
    first = env.partner[0].received.size();
    strobe.delete();
    strobe.push_back(64'h0000_0000_0000_02F8);
    transfers.push_back(masked_write(base + 64'h3000, 64, strobe, model));
    check_writes_done("strobes 02F8", transfers);
    check_mwrs("strobes 02F8", first, model);

    model.delete();
    transfers.delete();
    first = env.partner[0].received.size();
    strobe.delete();
    strobe.push_back(64'h0000_0000_0000_0FF3);
    transfers.push_back(masked_write(base + 64'h4000, 64, strobe, model));
    check_writes_done("strobes 0FF3", transfers);
    check_mwrs("strobes 0FF3", first, model);
    check_not_contained("directed strobes", 0);

    // Single and multi-beat writes, one 4 KB page each
    model.delete();
    transfers.delete();
    first = env.partner[0].received.size();
    for (int unsigned i = 0; i < StrobeWrites; i++) begin
      bit [AddrWidth-1:0] address;
      int unsigned bytes;
      bit [AddrWidth-1:0] page = base + StrobeRegion + AddrWidth'(PageBytes * i);
      if ($urandom_range(1) == 0) begin
        bit [5:0] offset = 6'($urandom_range(63));
        bytes   = $urandom_range(64 - int'(offset), 1);
        address = page + AddrWidth'(64 * $urandom_range(63)) + AddrWidth'(offset);
      end else begin
        bytes   = $urandom_range(1024, 65);
        address = page + AddrWidth'($urandom_range(PageBytes - bytes));
      end
      random_strobes(address, bytes, strobe);
      transfers.push_back(masked_write(address, bytes, strobe, model));
    end
    check_writes_done("random strobes", transfers);
    check_mwrs("random strobes", first, model);
    check_not_contained("random strobes", 0);
  endtask

  // ---------------------------------------------------------------------------
  // Small reads and their completions
  // ---------------------------------------------------------------------------
  // MRd the bridge must send for a byte range, from the Host AXI4 slave chapter
  static function void expected_mrd(bit [AddrWidth-1:0] address, int unsigned bytes,
                                    output bit [LengthWidth-1:0] length, output bit [3:0] first_be,
                                    output bit [3:0] last_be);
    bit [AddrWidth-1:0] last = address + AddrWidth'(bytes) - 1;
    length   = LengthWidth'((last >> 2) - (address >> 2) + 1);
    first_be = 4'hF << address[1:0];
    last_be  = 4'hF >> (3 - last[1:0]);
    if (length == 1) begin
      first_be &= last_be;
      last_be = 4'h0;
    end
  endfunction

  // Wait for the next request at port 0's completer
  task wait_request(int unsigned seen, output ikr_tlp request);
    request = null;
    for (int unsigned i = 0; i < AnswerCycles && request == null; i++) begin
      if (env.completer[0].requests.size() > seen) request = env.completer[0].requests[seen];
      else @(posedge env.pipe_vif[0].clk);
    end
  endtask

  // One CplD for a request, with the fields given and the memory's data from the DW of the
  // lower address
  function ikr_tlp small_completion(ikr_tlp request, int unsigned byte_count,
                                    bit [6:0] lower_address, int unsigned length);
    ikr_tlp cpl = env.completer[0].completion(request, CplSuccess, 1);
    bit [AddrWidth-1:0] dword = request.address | AddrWidth'({lower_address[6:2], 2'b00});
    cpl.byte_count = ByteCountWidth'(byte_count);
    cpl.lower_address = lower_address;
    cpl.length = LengthWidth'(length);
    for (int i = 0; i < 4 * int'(length); i++)
    cpl.payload.push_back(env.completer[0].read_byte(dword + AddrWidth'(i)));
    return cpl;
  endfunction

  // Narrow read of bytes at an offset, answered by one CplD as the completer must build it
  task small_read(bit [AddrWidth-1:0] offset, int unsigned bytes, bit [2:0] size);
    bit [AddrWidth-1:0] address = ikr_env::MmioBase[0] + SmallReadRegion + offset;
    string label = $sformatf("read of %0d bytes at %05h", bytes, SmallReadRegion + offset);
    bit [LengthWidth-1:0] length;
    bit [3:0] first_be;
    bit [3:0] last_be;
    int unsigned seen = env.completer[0].requests.size();
    ikr_tlp request;
    ikr_tlp cpl;
    ikr_axi_transfer read;
    expected_mrd(address, bytes, length, first_be, last_be);
    read = env.host.read(address, bytes, 8'h22);
    read.size = size;
    wait_request(seen, request);
    if (request == null) begin
      error($sformatf("%s: no MRd reached the partner", label));
      return;
    end
    if (request.kind != KindMemRead || request.address != (address & ~AddrWidth'(3)) ||
        request.length != length || request.first_be != first_be || request.last_be != last_be)
      error($sformatf(
            "%s: %s, expected MRd length %0d enables %h/%h",
            label,
            request.describe(),
            length,
            last_be,
            first_be
            ));
    cpl = small_completion(request, bytes, address[6:0], (int'(address[1:0]) + bytes + 3) / 4);
    $display("%0t %s: %s answered by %s", $time, label, request.describe(), cpl.describe());
    env.partner[0].send(cpl);
    wait_transfer(read, AnswerCycles);
    if (!read.done) begin
      error($sformatf("%s: no R", label));
      return;
    end
    if (read.resp != AxiRespOkay) error($sformatf("%s: R answered %0d", label, read.resp));
    if (read.data.size() != bytes)
      error($sformatf("%s: %0d bytes returned", label, read.data.size()));
    foreach (read.data[k]) begin
      bit [7:0] want = env.completer[0].read_byte(address + AddrWidth'(k));
      if (read.data[k] != want)
        error($sformatf("%s: byte %0d is %02h, memory holds %02h", label, k, read.data[k], want));
    end
  endtask

  // Narrow read of port 0 whose MRd the completer holds for a hand-made answer
  task held_read(string label, bit [AddrWidth-1:0] offset, int unsigned bytes,
                 output ikr_axi_transfer read, output ikr_tlp request);
    bit [AddrWidth-1:0] address = ikr_env::MmioBase[0] + SmallReadRegion + offset;
    int unsigned seen = env.completer[0].requests.size();
    read = env.host.read(address, bytes, 8'h23);
    read.size = 3'd0;
    wait_request(seen, request);
    if (request == null) error($sformatf("%s: no MRd reached the partner", label));
  endtask

  function ikr_tlp send_completion(string label, ikr_tlp request, int unsigned byte_count,
                                   bit [6:0] lower_address, int unsigned length);
    ikr_tlp cpl = small_completion(request, byte_count, lower_address, length);
    $display("%0t %s: %s answered by %s", $time, label, request.describe(), cpl.describe());
    env.partner[0].send(cpl);
    return cpl;
  endfunction

  task expect_read(string label, ikr_axi_transfer read, bit [1:0] resp);
    wait_transfer(read, AnswerCycles);
    if (!read.done) error($sformatf("%s: no R", label));
    else if (read.resp != resp)
      error($sformatf("%s: R answered %0d, expected %0d", label, read.resp, resp));
  endtask

  task clear_port_errors(int p);
    env.write_register(env.port_register(p, ikr_env::PortErrorStatus), StatusClearAll);
    env.write_register(env.port_register(p, PortCommand), 32'h2);
  endtask

  // Completions of one to seven bytes that fit their request, then three that do not
  task host_cpl_length();
    bit ok;
    bit [31:0] value;
    ikr_tlp cpl;
    ikr_tlp request;
    ikr_axi_transfer read;
    string label;
    longint unsigned seen;
    bring_up_plain(ok);
    if (!ok) return;
    env.knobs[0].withhold_completions = 1;

    small_read(64'h000, 1, 3'd0);
    small_read(64'h040, 2, 3'd1);
    small_read(64'h083, 2, 3'd0);
    small_read(64'h0C0, 5, 3'd0);
    small_read(64'h103, 1, 3'd0);
    small_read(64'h141, 3, 3'd0);
    small_read(64'h182, 6, 3'd0);
    small_read(64'h1C6, 2, 3'd1);
    small_read(64'h204, 4, 3'd2);
    small_read(64'h245, 7, 3'd0);
    check_not_contained("fitting completions", 0);

    // Byte count above the remaining one: dropped as unexpected, and the request goes on
    label = "CplD above the remaining byte count";
    held_read(label, 64'h300, 1, read, request);
    if (request != null) begin
      cpl = send_completion(label, request, 8, 7'h00, 2);
      env.wait_cycles(200);
      if (read.done) error($sformatf("%s: R answered %0d before the right CplD", label, read.resp));
      check_logged(0, ErrUnexpectedBit, cpl);
      check_not_contained(label, 0, 32'(1) << ErrUnexpectedBit);
      void'(send_completion(label, request, 1, 7'h00, 1));
      expect_read(label, read, AxiRespOkay);
      if (read.data.size() != 1 || read.data[0] != env.completer[0].read_byte(read.address))
        error($sformatf("%s: wrong data after the right CplD", label));
    end
    clear_port_errors(0);

    // Byte count below the remaining one: completion length error, SLVERR, no containment
    label = "CplD below the remaining byte count";
    held_read(label, 64'h340, 8, read, request);
    if (request != null) begin
      cpl = send_completion(label, request, 4, 7'h40, 1);
      expect_read(label, read, AxiRespSlverr);
      env.wait_cycles(16);
      check_logged(0, ErrLengthBit, cpl);
      check_not_contained(label, 0, 32'(1) << ErrLengthBit);
    end
    clear_port_errors(0);

    // Length 3 for byte count 8 at lower address 0 breaks M9: malformed, contained
    label = "CplD length above M9";
    held_read(label, 64'h380, 8, read, request);
    if (request != null) begin
      cpl = send_completion(label, request, 8, 7'h00, 3);
      wait_contained(0, AnswerCycles, ok, seen);
      expect_read(label, read, AxiRespSlverr);
      check_logged(0, ErrMalformedBit, cpl);
      env.read_register(env.port_register(0, ikr_env::PortErrorStatus), value);
      if (value[ErrLengthBit] || value[ErrUnexpectedBit])
        error($sformatf("%s: ERROR_STATUS %08h, the malformed CplD counted again", label, value));
    end
    check_not_contained("other port", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Link B interrupt after a return to x8
  // ---------------------------------------------------------------------------
  // A CplD from link B's partner for a tag the design never issued
  function void send_stray_completion_b();
    ikr_tlp cpl = new();
    cpl.kind = KindCplData;
    cpl.requester_id = ikr_env::RequesterIdB[0];
    cpl.completer_id = env.completer_b[0].completer_id;
    cpl.tag = StrayTag;
    cpl.status = CplSuccess;
    cpl.byte_count = 4;
    cpl.lower_address = 7'h00;
    cpl.length = 1;
    cpl.fill_payload();
    env.partner_b[0].send(cpl);
  endfunction

  task expect_irq(string label, logic [LinkTargetCount-1:0] expected);
    if (ikr_irq !== expected)
      error($sformatf("%s: irq %04b, expected %04b", label, ikr_irq, expected));
  endtask

  // Unexpected completion on link B, seen in its ERROR_STATUS and on irq[1]
  task raise_link_b_error(string label);
    bit [31:0] status;
    send_stray_completion_b();
    for (int unsigned i = 0; i < StatusPolls; i++) begin
      read_link(1, ikr_env::PortErrorStatus, status);
      if (status != 0) break;
      env.wait_cycles(32);
    end
    if (status != 32'(1) << ErrUnexpectedBit)
      error($sformatf("%s: link B ERROR_STATUS %08h, expected 00000002", label, status));
    env.wait_cycles(4);
    expect_irq(label, 4'b0010);
  endtask

  // An APB write with irq recorded each cycle until some cycles after its access phase
  task traced_write(bit [15:0] address, bit [31:0] value);
    irq_trace.delete();
    access_index = -1;
    fork
      env.write_register(address, value);
      begin
        int unsigned tail = 0;
        virtual ikr_apb_if apb = env.apb.vif;
        while (tail < IrqTailCycles) begin
          @(posedge env.pipe_vif[0].clk);
          // Values of the cycle that ends at this edge
          if (apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == address)
            access_index = irq_trace.size();
          irq_trace.push_back(ikr_irq);
          if (access_index >= 0) tail++;
        end
      end
    join
  endtask

  // irq[1] high in the cycle after the access phase and low from the second cycle on
  function void check_irq_fall(string label);
    if (access_index < 0) begin
      error($sformatf("%s: access phase of the write not seen", label));
      return;
    end
    if (irq_trace[access_index+1][1] !== 1'b1)
      error($sformatf(
            "%s: irq[1] low in the cycle after the access phase, two cycles expected", label));
    for (int i = access_index + 2; i < irq_trace.size(); i++)
    if (irq_trace[i] !== 4'b0000) begin
      error($sformatf(
            "%s: irq %04b %0d cycles after the access phase, low expected from 2",
            label,
            irq_trace[i],
            i - access_index
            ));
      break;
    end
  endfunction

  task host_irq_link_b(bit mask);
    bit ok;
    bit [31:0] value;
    string how = mask ? "masked" : "cleared";
    bif_start(ok);
    if (!ok) return;
    expect_irq("bifurcated, before the error", 4'b0000);

    // The fall while bifurcated, which the return to x8 must keep
    raise_link_b_error("bifurcated");
    if (mask) traced_write(env.link_register(1, PortErrorMask), MaskReset | 32'h2);
    else traced_write(env.link_register(1, ikr_env::PortErrorStatus), StatusClearAll);
    check_irq_fall($sformatf("bifurcated, %s", how));
    write_link(1, ikr_env::PortErrorStatus, StatusClearAll);
    write_link(1, PortErrorMask, MaskReset);
    read_link(1, ikr_env::PortErrorStatus, value);
    if (value != 0) error($sformatf("bifurcated: link B ERROR_STATUS %08h after the clear", value));
    raise_link_b_error("bifurcated, again");

    // Both links disabled, then x8
    env.disable_port(0, UpPolls, ok);
    if (!ok) begin
      error("port 0 links did not reach disabled");
      return;
    end
    env.set_port_mode(0, ModeX8, ok);
    if (!ok) error("port 0 refused the mode command to x8 with both links disabled");
    mode_of[0] = ModeX8;
    env.read_register(env.port_register(0, ikr_env::PortMode), value);
    if (value != 32'h0000_0002)
      error($sformatf("link A PORT_MODE %08h after x8, expected 2", value));
    env.wait_cycles(100);
    expect_irq("x8, before the write", 4'b0010);

    if (mask) traced_write(env.link_register(1, PortErrorMask), MaskReset | 32'h2);
    else traced_write(env.link_register(1, ikr_env::PortErrorStatus), StatusClearAll);
    check_irq_fall($sformatf("x8, %s", how));

    // Masking leaves the status bit, a clear empties the register
    read_link(1, ikr_env::PortErrorStatus, value);
    if (value != (mask ? 32'h2 : 32'h0))
      error($sformatf(
            "x8, %s: link B ERROR_STATUS %08h, expected %08h", how, value, mask ? 32'h2 : 32'h0));
    env.wait_cycles(200);
    expect_irq($sformatf("x8, %s, later", how), 4'b0000);
  endtask

  // Only this class's tests, because the caller has already offered the name to the others
  virtual task dispatch(string name, output bit found);
    found = 1;
    case (name)
      "host_mwr_byte_enables": host_mwr_byte_enables();
      "host_cpl_length": host_cpl_length();
      "host_irq_link_b_clear": host_irq_link_b(0);
      "host_irq_link_b_mask": host_irq_link_b(1);
      default: found = 0;
    endcase
  endtask
endclass
// verilator lint_on UNUSEDSIGNAL

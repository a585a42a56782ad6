// Unit testbench of sd_map.
module tb;
  import sd_pkg::*;
  import sd_tb_math_pkg::bits_of;

  localparam real PI = 3.14159265358979323846;
  localparam int unsigned LATENCY = 7;
  localparam int unsigned FIRST_GAP = 8;  // clocks between first items, sd_map's least
  localparam int unsigned CARRIER_GAP = 6;  // clocks from an item to the next first item of its carrier
  localparam real METRIC_ERROR = 0.0094;  // bound of the design's max-log error, sample LSBs

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  sym_item_t sym_in;
  map_hdr_t hdr_in;
  llr_item_t llr_out;
  dma_hdr_t hdr_out;
  burst_end_t end_out;

  always #5 clk = ~clk;

  sd_map u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_sym  (sym_in),
      .i_hdr  (hdr_in),
      .o_llr  (llr_out),
      .o_hdr  (hdr_out),
      .o_end  (end_out)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // Unit point of a label, b0 in the most significant label bit
  function automatic void point(input mod_t modulation, input int label, output real re,
                                output real im);
    int k_of_label[8] = '{
        0,
        1,
        3,
        2,
        7,
        6,
        4,
        5
    };  // 000:0 001:1 010:3 011:2 100:7 101:6 110:4 111:5
    case (modulation)
      MOD_BPSK: begin
        re = (1.0 - 2.0 * label) / $sqrt(2.0);
        im = re;
      end
      MOD_8PSK: begin
        re = $cos(PI / 4.0 * k_of_label[label]);
        im = $sin(PI / 4.0 * k_of_label[label]);
      end
      default: begin
        re = (1.0 - 2.0 * ((label >> 1) & 1)) / $sqrt(2.0);
        im = (1.0 - 2.0 * (label & 1)) / $sqrt(2.0);
      end
    endcase
  endfunction

  function automatic real max_log(mod_t modulation, int bit_index, real zr, real zi);
    real best0;
    real best1;
    int  nbits;
    nbits = bits_of(modulation);
    best0 = -1.0e30;
    best1 = -1.0e30;
    for (int label = 0; label < (1 << nbits); label++) begin
      real pr;
      real pi_;
      real c;
      point(modulation, label, pr, pi_);
      c = zr * pr + zi * pi_;
      if (((label >> (nbits - 1 - bit_index)) & 1) == 0) begin
        if (c > best0) best0 = c;
      end else if (c > best1) best1 = c;
    end
    return best0 - best1;
  endfunction

  typedef struct {
    bit valid;
    carrier_t carrier;
    bit first;
    bit last;
    bit dropped;
    int count;
    bit llr6;
    string info;
    int llr[3];
    bit either[3];  // the value lies on a rounding edge within the design's error
    int alt[3];  // the neighbour accepted on a rounding edge
    dma_hdr_t hdr;
    longint sent;
  } expect_t;

  function automatic int saturate(int value, bit llr6);
    int high;
    high = llr6 ? 31 : 7;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  typedef struct {
    map_hdr_t hdr;
    int count;
    int drop_at;
    int position;
    real amplitude;
    real sigma;
    int kind;  // 0 noisy points, 1 exact points, 2 any sample, 3 corners
  } burst_t;

  burst_t bursts[LANE_CHANNELS];
  bit open_burst[LANE_CHANNELS];
  expect_t queue[$];
  longint cycle = 0;
  longint last_first = -100;
  longint last_item[LANE_CHANNELS] = '{default: -100};
  int errors = 0;
  int checked_items = 0;
  int checked_llrs = 0;
  int either_llrs = 0;
  int saturated = 0;
  int gray_checked = 0;
  int ends = 0;
  int dropped_items = 0;
  int tight_firsts = 0;
  int base_carrier = 0;
  int send_percent = 100;
  int kind_mask = 4'b0111;
  string test_name;
  bit reset_seen = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, message);
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic void new_burst(int c);
    burst_t b;
    mod_t   mods[3] = '{MOD_BPSK, MOD_QPSK, MOD_8PSK};
    b.hdr = map_hdr_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    b.hdr.carrier = carrier_t'(base_carrier + c);
    b.hdr.desc.modulation = mods[$urandom_range(2, 0)];
    b.hdr.desc.llr6 = 1'($urandom());
    do b.kind = $urandom_range(3, 0); while (!kind_mask[b.kind]);
    b.amplitude = real'($urandom_range(20000, 100));
    b.sigma = b.amplitude * real'($urandom_range(60, 5)) / 100.0;
    // scale near 2a/N0 / q, sometimes far above or below
    b.hdr.llr_mant = 16'($urandom_range(65535, 16384));
    b.hdr.llr_exp = 5'($clog2(int'(b.amplitude)) + 16 + $urandom_range(6, 0) - 3);
    if ($urandom_range(9, 0) == 0) b.hdr.llr_exp = 5'($urandom());
    if (b.kind == 3) b.hdr.llr_exp = 5'($urandom_range(31, 0));
    b.count = $urandom_range(80, 4);
    b.drop_at = ($urandom_range(5, 0) == 0) ? $urandom_range(b.count - 1, 0) : -1;
    b.position = 0;
    bursts[c] = b;
    open_burst[c] = 1'b1;
  endfunction

  function automatic expect_t predict(sym_item_t item, map_hdr_t hdr, burst_t b, int label,
                                      bit exact);
    expect_t e;
    real zr;
    real zi;
    real scale;
    e.valid = 1'b1;
    e.carrier = item.carrier;
    e.first = item.first;
    e.last = item.last;
    e.dropped = item.dropped;
    e.hdr.desc = hdr.desc;
    e.hdr.freq = hdr.freq;
    e.hdr.phase = hdr.phase;
    e.hdr.timing = hdr.timing;
    e.hdr.amplitude = hdr.amplitude;
    e.hdr.snr_db = hdr.snr_db;
    e.hdr.metric = hdr.metric;
    e.hdr.start_offset = hdr.start_offset;
    e.count = item.dropped ? 0 : bits_of(b.hdr.desc.modulation);
    e.llr6 = b.hdr.desc.llr6;
    zr = real'($signed(item.data.re));
    zi = real'($signed(item.data.im));
    e.info = $sformatf(
        "mod %0d z %0d %0d mant %0d exp %0d",
        b.hdr.desc.modulation,
        int'(zr),
        int'(zi),
        b.hdr.llr_mant,
        b.hdr.llr_exp
    );
    zr = real'($signed(item.data.re));
    zi = real'($signed(item.data.im));
    scale = real'(b.hdr.llr_mant) * $pow(2.0, -real'(b.hdr.llr_exp));
    for (int k = 0; k < 3; k++) begin
      e.llr[k] = 0;
      e.either[k] = 1'b0;
      e.alt[k] = 0;
      if (k < e.count) begin
        real v;
        real low;
        real tol;
        v = max_log(b.hdr.desc.modulation, k, zr, zi) * scale;
        if (v > 1000.0) v = 1000.0;
        if (v < -1000.0) v = -1000.0;
        low = $floor(v + 0.5);
        e.llr[k] = saturate(int'(low), b.hdr.desc.llr6);
        tol = METRIC_ERROR * scale + 1.0e-9;
        if (v + 0.5 - low < tol) begin
          e.either[k] = 1'b1;
          e.alt[k] = saturate(int'(low) - 1, b.hdr.desc.llr6);
        end else if (low + 1.0 - (v + 0.5) < tol) begin
          e.either[k] = 1'b1;
          e.alt[k] = saturate(int'(low) + 1, b.hdr.desc.llr6);
        end
        // Gray map: an exact point gives every bit's sign
        if (exact && !item.dropped) begin
          gray_checked++;
          if (((label >> (e.count - 1 - k)) & 1) == 0 ? (v <= 0.0) : (v >= 0.0)) begin
            fail($sformatf(
                 "model sign of bit %0d of label %0d: mod %0d z %0d %0d v %f",
                 k,
                 label,
                 b.hdr.desc.modulation,
                 $signed(
                     item.data.re
                 ),
                 $signed(
                     item.data.im
                 ),
                 v
                 ));
          end
        end
      end
    end
    return e;
  endfunction

  task automatic drive_cycle();
    sym_item_t item;
    int candidates[$];
    item = '0;
    // a new burst waits until the last first item is FIRST_GAP clocks old and
    // the last item of its carrier CARRIER_GAP clocks old
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (open_burst[c] || (cycle - last_first >= FIRST_GAP && cycle - last_item[c] >= CARRIER_GAP))
        candidates.push_back(c);
    end
    if (candidates.size() != 0 && $urandom_range(99, 0) < send_percent) begin
      int c;
      int label;
      burst_t b;
      c = candidates[$urandom_range(candidates.size()-1, 0)];
      if (!open_burst[c]) new_burst(c);
      b = bursts[c];
      item.valid = 1'b1;
      item.carrier = carrier_t'(base_carrier + c);
      item.first = (b.position == 0);
      if (item.first) begin
        if (cycle - last_first == FIRST_GAP) tight_firsts++;
        last_first = cycle;
      end
      last_item[c] = cycle;
      item.dropped = (b.position == b.drop_at);
      item.last = item.dropped || (b.position == b.count - 1);
      item.index = 12'(64 + b.position);
      label = $urandom_range((1 << bits_of(b.hdr.desc.modulation)) - 1, 0);
      case (b.kind)
        0, 1: begin
          real pr;
          real pi_;
          real zr;
          real zi;
          point(b.hdr.desc.modulation, label, pr, pi_);
          zr = b.amplitude * pr + ((b.kind == 0) ? b.sigma * gauss() : 0.0);
          zi = b.amplitude * pi_ + ((b.kind == 0) ? b.sigma * gauss() : 0.0);
          item.data.re = 16'($rtoi($floor(zr + 0.5)));
          item.data.im = 16'($rtoi($floor(zi + 0.5)));
        end
        2: item.data = cplx_t'($urandom());
        default: begin
          sample_t corners[4] = '{16'sh7fff, -16'sh8000, 16'sh7ffe, -16'sh7fff};
          item.data.re = corners[$urandom_range(3, 0)];
          item.data.im = corners[$urandom_range(3, 0)];
        end
      endcase
      // sd_trk holds its header until the next first item
      if (item.first) hdr_in <= b.hdr;
      begin
        expect_t e;
        e = predict(item, b.hdr, b, label, b.kind == 1);
        e.sent = cycle;
        queue.push_back(e);
      end
      bursts[c].position++;
      if (item.last) open_burst[c] = 1'b0;
    end
    sym_in <= item;
  endtask

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  task automatic check_output();
    expect_t e;
    if (end_out.valid != (llr_out.valid && llr_out.last)) fail("burst end without the last item");
    if (end_out.valid) begin
      ends++;
      if (end_out.carrier != llr_out.carrier) fail("burst end carrier");
    end
    if (!llr_out.valid) return;
    if (queue.size() == 0) begin
      fail("unexpected output");
      return;
    end
    e = queue.pop_front();
    checked_items++;
    if (cycle - e.sent != LATENCY + 1) fail($sformatf("latency %0d", cycle - e.sent - 1));
    if (llr_out.carrier != e.carrier || llr_out.first != e.first || llr_out.last != e.last
        || llr_out.dropped != e.dropped || int'(llr_out.count) != e.count) begin
      fail($sformatf(
           "flags: carrier %0d first %0b last %0b dropped %0b count %0d, expected %0d %0b %0b %0b %0d",
           llr_out.carrier,
           llr_out.first,
           llr_out.last,
           llr_out.dropped,
           llr_out.count,
           e.carrier,
           e.first,
           e.last,
           e.dropped,
           e.count
           ));
    end
    if (e.dropped) dropped_items++;
    if (llr_out.first && hdr_out != e.hdr) fail("header");
    for (int k = 0; k < 3; k++) begin
      int got;
      got = int'($signed(llr_out.llr[k*LLR_W+:LLR_W]));
      if (k >= e.count) begin
        if (got != 0) fail($sformatf("unused LLR slot %0d is %0d", k, got));
        continue;
      end
      checked_llrs++;
      if (got == (e.llr6 ? 31 : 7) || got == (e.llr6 ? -32 : -8)) saturated++;
      if (e.either[k] && e.alt[k] != e.llr[k]) begin
        either_llrs++;
        if (got != e.llr[k] && got != e.alt[k]) begin
          fail($sformatf(
               "LLR %0d is %0d, expected %0d or %0d (llr6 %0b) %s",
               k,
               got,
               e.llr[k],
               e.alt[k],
               e.llr6,
               e.info
               ));
        end
      end else if (got != e.llr[k]) begin
        fail($sformatf("LLR %0d is %0d, expected %0d %s", k, got, e.llr[k], e.info));
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    if (rst_n) check_output();
    else if (reset_seen && (llr_out.valid || end_out.valid)) fail("output valid in reset");
    reset_seen = !rst_n;
  endtask

  task automatic reset_all();
    rst_n  <= 1'b0;
    sym_in <= '0;
    queue.delete();
    for (int c = 0; c < LANE_CHANNELS; c++) open_burst[c] = 1'b0;
    repeat (3) step();
    rst_n <= 1'b1;
  endtask

  task automatic traffic(int cycles);
    repeat (cycles) begin
      drive_cycle();
      step();
    end
  endtask

  task automatic drain();
    // close every burst, then let the pipeline empty
    send_percent = 100;
    for (int guard = 0; guard < 100000; guard++) begin
      bit any;
      any = 1'b0;
      for (int c = 0; c < LANE_CHANNELS; c++) any |= open_burst[c];
      if (!any) break;
      begin
        int c;
        c = -1;
        for (int k = 0; k < LANE_CHANNELS; k++) if (open_burst[k] && c < 0) c = k;
        drive_one(c);
      end
      step();
    end
    sym_in <= '0;
    repeat (LATENCY + 4) step();
    if (queue.size() != 0) fail($sformatf("%0d items never left", queue.size()));
  endtask

  task automatic drive_one(int c);
    int label;
    burst_t b;
    sym_item_t item;
    expect_t e;
    b = bursts[c];
    item = '0;
    item.valid = 1'b1;
    item.carrier = carrier_t'(base_carrier + c);
    item.first = (b.position == 0);
    item.dropped = (b.position == b.drop_at);
    item.last = item.dropped || (b.position == b.count - 1);
    item.index = 12'(64 + b.position);
    label = $urandom_range((1 << bits_of(b.hdr.desc.modulation)) - 1, 0);
    item.data = cplx_t'($urandom());
    if (item.first) hdr_in <= b.hdr;
    e = predict(item, b.hdr, b, label, 1'b0);
    e.sent = cycle;
    queue.push_back(e);
    bursts[c].position++;
    last_item[c] = cycle;
    if (item.last) open_burst[c] = 1'b0;
    sym_in <= item;
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("base=%d", base_carrier));
    void'($urandom(seed));
    sym_in = '0;
    hdr_in = '0;
    reset_all();
    case (test_name)
      "random": begin
        kind_mask = 4'b0101;
        send_percent = 70;
        traffic(40000);
      end
      "gray": begin
        kind_mask = 4'b0010;
        traffic(20000);
        if (gray_checked == 0) fail("no Gray map checked");
      end
      "saturation": begin
        kind_mask = 4'b1100;
        traffic(20000);
        if (saturated < 1000) fail($sformatf("only %0d saturated LLRs", saturated));
      end
      "reset": begin
        kind_mask = 4'b0111;
        for (int r = 0; r < 4; r++) begin
          traffic(1500 + 700 * r);
          reset_all();
        end
        traffic(3000);
      end
      default: fail({"unknown test ", test_name});
    endcase
    drain();
    $display(
        "checked %0d items, %0d LLRs (%0d on a rounding edge), %0d saturated, %0d Gray signs, %0d dropped, %0d ends, %0d first items %0d clocks after the previous one",
        checked_items, checked_llrs, either_llrs, saturated, gray_checked, dropped_items, ends,
        tight_firsts, FIRST_GAP);
    if (checked_llrs == 0 || dropped_items == 0) fail("nothing checked");
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    fail("watchdog expired");
    $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule

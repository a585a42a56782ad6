// Protocol rules at the APB and AXI ports of sd_bdm, bound into the block.
module sd_tb_port_checker
  import sd_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_psel,
    input logic                    i_penable,
    input logic                    i_pwrite,
    input logic [  APB_ADDR_W-1:0] i_paddr,
    input logic [  APB_DATA_W-1:0] i_pwdata,
    input logic [             3:0] i_pstrb,
    input logic [  APB_DATA_W-1:0] o_prdata,
    input logic                    o_pready,
    input logic                    o_pslverr,
    input logic [    AXI_ID_W-1:0] o_awid,
    input logic [  AXI_ADDR_W-1:0] o_awaddr,
    input logic [             7:0] o_awlen,
    input logic [             2:0] o_awsize,
    input logic [             1:0] o_awburst,
    input logic [             3:0] o_awcache,
    input logic [             2:0] o_awprot,
    input logic                    o_awvalid,
    input logic                    i_awready,
    input logic [  AXI_DATA_W-1:0] o_wdata,
    input logic [  AXI_STRB_W-1:0] o_wstrb,
    input logic                    o_wlast,
    input logic                    o_wvalid,
    input logic                    i_wready,
    input logic [    AXI_ID_W-1:0] i_bid,
    input logic [             1:0] i_bresp,
    input logic                    i_bvalid,
    input logic                    o_bready,
    input logic                    o_irq,
    input logic [NUM_CARRIERS-1:0] o_carrier_active
);

  // OUTSTANDING WRITES AND APB WAITS
  int   outstanding;
  int   apb_wait;
  int   w_beats;
  int   aw_beats_owed;
  logic in_reset = 1'b0;  // outputs are checked from the second clock of a reset

  always_ff @(posedge i_clk) begin
    in_reset <= !i_rst_n;
    if (!i_rst_n) begin
      outstanding <= 0;
      apb_wait <= 0;
    end else begin
      outstanding <= outstanding + int'(o_awvalid && i_awready) - int'(i_bvalid && o_bready);
      if (i_psel && i_penable && !o_pready) apb_wait <= apb_wait + 1;
      else apb_wait <= 0;
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n && in_reset |-> !o_pready && !o_awvalid && !o_wvalid && !o_bready)
  else $error("port active while in reset");

  // AXI WRITE ADDRESS
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ) && $stable(
      o_awid
  ))
  else $error("AW dropped or changed before AWREADY");

  a_aw_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid |-> o_awburst == 2'd1 && o_awsize == 3'd3 && o_awlen <= 8'd15 && o_awcache == 4'b0011 && o_awprot == 3'b000 && o_awaddr[2:0] == 3'd0)
  else $error("AW burst type, size, length, cache, prot or alignment");

  // No burst crosses a 4 KB boundary (doc/interface.rst, AXI)
  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid |-> ({1'b0, o_awaddr[11:0]} + 13'((o_awlen + 1) * 8)) <= 13'd4096)
  else $error("AW burst crosses a 4 KB boundary");

  // AXI WRITE DATA
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ))
  else $error("W dropped or changed before WREADY");

  // AXI WRITE RESPONSE, driven by the testbench memory
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bvalid && !o_bready |=> i_bvalid && $stable(
      i_bid
  ) && $stable(
      i_bresp
  ))
  else $error("testbench B channel dropped a response");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding <= 4 && outstanding >= 0)
  else $error("%0d writes outstanding", outstanding);

  // APB
  a_apb_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> i_psel && i_penable)
  else $error("APB setup phase not followed by an access phase");

  a_apb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ))
  else $error("APB request changed during wait states");

  a_apb_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_wait <= 8)
  else $error("APB access held more than 8 wait states");

  // STATUS OUTPUTS
  a_nyquist_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_carrier_active[UNUSED_CARRIER])
  else $error("carrier 8 active");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_pready, o_awvalid, o_wvalid, o_bready, o_irq, o_carrier_active}
  ))
  else $error("control output unknown");

  // RECORD ORDER
  // The checker follows REC_BASE and REC_SIZE from the APB writes and decodes
  // word 0 of every record write. Records of a carrier must carry
  // consecutive sequence numbers from 0 after reset, so none is lost or
  // written twice. W may lead AW, so first beats and AW kinds wait in queues.
  // A record selected before a write to REC_BASE or REC_SIZE may still be
  // placed by the ring as it was, so a write into the ring before the last
  // change counts as a record too.
  localparam logic [15:0] REG_REC_BASE_ADDR = 16'h040;
  localparam logic [15:0] REG_REC_SIZE_ADDR = 16'h044;

  logic [31:0] rec_base;
  logic [15:0] rec_size;
  logic [31:0] rec_base_old;
  logic [15:0] rec_size_old;
  logic        w_first;
  logic        rec_order_bad;
  logic        rec_seen;
  int          rec_checked;
  logic [15:0] rec_next_seq [NUM_CARRIERS];
  bit          aw_is_record [$];
  logic [63:0] w_first_beat [$];

  always_ff @(posedge i_clk) begin
    logic [31:0] base_next;
    logic [15:0] size_next;
    logic [63:0] word;
    logic [ 3:0] carrier;
    bit          is_record;
    rec_order_bad <= 1'b0;
    rec_seen <= 1'b0;
    if (!i_rst_n) begin
      rec_base <= '0;
      rec_size <= '0;
      rec_base_old <= '0;
      rec_size_old <= '0;
      w_first  <= 1'b1;
      for (int c = 0; c < NUM_CARRIERS; c++) rec_next_seq[c] <= '0;
      aw_is_record.delete();
      w_first_beat.delete();
    end else begin
      base_next = rec_base;
      size_next = rec_size;
      if (i_psel && i_penable && o_pready && i_pwrite && !o_pslverr) begin
        for (int b = 0; b < 4; b++) begin
          if (i_paddr == REG_REC_BASE_ADDR && i_pstrb[b]) base_next[8*b+:8] = i_pwdata[8*b+:8];
          if (i_paddr == REG_REC_SIZE_ADDR && i_pstrb[b] && b < 2)
            size_next[8*b+:8] = i_pwdata[8*b+:8];
        end
      end
      rec_base <= base_next;
      rec_size <= size_next;
      if (base_next != rec_base || size_next != rec_size) begin
        rec_base_old <= rec_base;
        rec_size_old <= rec_size;
      end
      if (o_awvalid && i_awready)
        aw_is_record.push_back((o_awaddr >= rec_base && o_awaddr < rec_base + 32 * rec_size) ||
                               (o_awaddr >= rec_base_old && o_awaddr < rec_base_old + 32 * rec_size_old));
      if (o_wvalid && i_wready) begin
        if (w_first) w_first_beat.push_back(o_wdata);
        w_first <= o_wlast;
      end
      while (aw_is_record.size() > 0 && w_first_beat.size() > 0) begin
        is_record = aw_is_record.pop_front();
        word = w_first_beat.pop_front();
        if (is_record) begin
          carrier = word[19:16];
          rec_seen <= 1'b1;
          rec_checked <= rec_checked + 1;
          if (word[15:0] != rec_next_seq[carrier]) begin
            rec_order_bad <= 1'b1;
            $display("ERROR: record of carrier %0d with sequence %0d, expected %0d", carrier,
                     word[15:0], rec_next_seq[carrier]);
          end
          rec_next_seq[carrier] <= word[15:0] + 16'd1;
        end
      end
    end
  end

  final $display("port checker: %0d record writes checked for order", rec_checked);

  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_seen |-> !rec_order_bad)
  else $error("record out of sequence, lost or repeated");

endmodule

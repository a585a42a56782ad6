// Burst header with the whole descriptor, as the sd_trk and sd_dma benches draw it.
package sd_tb_hdr_pkg;
  import sd_pkg::*;

  // The layout that sd_est once held. Verilator's $urandom draws into a
  // packed struct follow its layout, so this keeps each seed's stimulus.
  typedef struct packed {
    burst_desc_t desc;
    logic signed [15:0] freq;
    logic signed [15:0] phase;
    logic signed [15:0] phase_payload;
    logic signed [15:0] timing;
    logic [15:0] amplitude;
    logic signed [15:0] snr_db;
    logic [15:0] metric;
    logic signed [15:0] start_offset;
    logic [15:0] llr_mant;
    logic [4:0] llr_exp;
  } tb_hdr_t;
endpackage

// Bookkeeping of the ticket-bank harnesses, placed after the reference's decisions and dec_sf.

  // Pointers that have moved to a superframe since RUN rose
  logic [NUM_CARRIERS-1:0] entered = '0;

  always_ff @(posedge clk) begin
    if (first) begin
      entered <= '0;
    end else if (u_btp.u_fetch.job &&
        u_btp.u_fetch.job_ptr_nxt.superframe != u_btp.u_fetch.job_ptr.superframe) begin
      entered[u_btp.u_fetch.job_carrier] <= 1'b1;
    end
  end

  // Pointers, candidate and their lag behind the latest decision
  ptr_state_t [NUM_CARRIERS-1:0] state;
  ptr_t [NUM_CARRIERS-1:0] ptr;
  cand_t cand;
  logic [SF_W-1:0] cand_lag;
  logic [NUM_CARRIERS-1:0][SF_W-1:0] lag;
  logic [NUM_CARRIERS-1:0] lag_ok;

  assign state = u_btp.u_fetch.state_r;
  assign ptr = u_btp.u_fetch.ptr_r;
  assign cand = u_btp.u_fetch.cand_r;
  assign cand_lag = dec_sf - cand.ptr.superframe;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      lag[c] = dec_sf - ptr[c].superframe;
      lag_ok[c] = c >= USED || !entered[c] ||
          (lag[c] <= SF_W'(LAG_MAX) && lag[c] < SF_W'(decisions));
    end
  end

  // Time base and settings as the superframe timer holds them
  time_t now_t;
  logic [SF_TAG_W-1:0] tag_d;
  logic [31:0] len_c;
  logic [31:0] delay_c;

  assign now_t   = u_btp.u_frame.time_r;
  assign tag_d   = dec_sf[SF_TAG_W-1:0];
  assign len_c   = u_btp.u_frame.len_m1_r + 1'b1;
  assign delay_c = 32'(u_btp.u_frame.delay_r);

  // Clocks in PTR_ADV without the job, and a due bit lost in PTR_SLOT
  logic [USED-1:0][3:0] adv_stay = '0;
  logic [USED-1:0] due_lost = '0;

  always_ff @(posedge clk) begin
    for (int c = 0; c < USED; c++) begin
      adv_stay[c] <= (!first && state[c] == PTR_ADV && adv_stay[c] != 4'hf &&
          !(u_btp.u_fetch.job && u_btp.u_fetch.job_carrier == carrier_t'(c))) ? adv_stay[c] + 1'b1 : 4'd0;
      due_lost[c] <= !first && state[c] == PTR_SLOT && u_btp.u_fetch.due_bits[c] && !u_btp.u_fetch.due_hot[c];
    end
  end

  // Clocks a pointer may still take to leave its superframe
  function automatic int unsigned budget(input ptr_state_t st, input logic more,
                                         input int unsigned stage, input int unsigned stay,
                                         input logic lost);
    int unsigned adv0;
    int unsigned adv1;
    adv0 = ADV_MAX + 1;
    adv1 = 2 * ADV_MAX + 12;
    case (st)
      PTR_ADV:  return (more ? adv1 : adv0) - stay;
      PTR_SLOT: return 2 - 32'(lost) + (more ? adv1 : adv0);
      PTR_BUSY: return 9 - stage + 2 + (more ? adv1 : adv0);
      default:  return 0;
    endcase
  endfunction

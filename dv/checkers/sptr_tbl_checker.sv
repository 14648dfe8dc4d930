// Assertions on the table unit and its RAM ports.
module sptr_tbl_checker #(
    parameter INSTR_AW  = 14,
    parameter ACCT_AW   = 12,
    parameter ISSUER_AW = 10,
    parameter INS_W     = 193,
    parameter ACC_W     = 266,
    parameter ISS_W     = 65,
    parameter GATE_X    = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tbl_sweep_done,
    input logic             rx_lkp_valid,
    input logic [INS_W-1:0] tbl_ins_entry,
    input logic [ACC_W-1:0] tbl_acc_entry,
    input logic [ISS_W-1:0] tbl_iss_entry,
    input logic             tbl_ins_perr,
    input logic             tbl_acc_perr,
    input logic             tbl_iss_perr,
    input logic             oot_xlkp_valid,
    input logic [INS_W-1:0] tbl_x_ins_entry,
    input logic             tbl_x_ins_perr,
    input logic             csr_ins_req,
    input logic             csr_ins_rdbk,
    input logic [     15:0] csr_ins_index,
    input logic [INS_W-1:0] csr_ins_wdata,
    input logic             csr_ins_inject,
    input logic             tbl_ins_done,
    input logic             csr_acc_req,
    input logic             csr_acc_rdbk,
    input logic [     15:0] csr_acc_index,
    input logic [ACC_W-1:0] csr_acc_wdata,
    input logic             csr_acc_inject,
    input logic             tbl_acc_done,
    input logic             csr_iss_req,
    input logic             csr_iss_rdbk,
    input logic [     15:0] csr_iss_index,
    input logic [ISS_W-1:0] csr_iss_wdata,
    input logic             csr_iss_inject,
    input logic             tbl_iss_done,
    input logic             tbl_perr_valid,
    input logic [      3:0] tbl_perr_table,
    input logic             ins_lkp_rd,
    input logic             ins_x_go,
    input logic             ins_xlkp_load,
    input logic             ins_sweep_wr,
    input logic             ins_sw_go,
    input logic             ins_ram_en,
    input logic             ins_ram_we,
    input logic             acc_lkp_rd,
    input logic             acc_sweep_wr,
    input logic             acc_sw_go,
    input logic             acc_ram_en,
    input logic             acc_ram_we,
    input logic             iss_lkp_rd,
    input logic             iss_sweep_wr,
    input logic             iss_sw_go,
    input logic             iss_ram_en,
    input logic             iss_ram_we
);

  localparam int SweepAw = (INSTR_AW > ACCT_AW) ?
      ((INSTR_AW > ISSUER_AW) ? INSTR_AW : ISSUER_AW) :
      ((ACCT_AW > ISSUER_AW) ? ACCT_AW : ISSUER_AW);
  localparam int SweepBound = (1 << SweepAw) + 4;
  localparam int LkpLat = 6;
  localparam int XlkpLatMax = 3;
  // In Gate-X a command can also wait behind a report lookup.
  localparam int InsDoneMax = (GATE_X != 0) ? 6 : 4;

  // SWEEP
  int unsigned cycles_since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < SweepBound + 1) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  a_sweep_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      cycles_since_reset >= SweepBound |-> tbl_sweep_done)
  else $error("table sweep did not end within %0d cycles", SweepBound);

  a_sweep_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_sweep_done |=> tbl_sweep_done);

  a_no_done_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tbl_sweep_done |-> !tbl_ins_done && !tbl_acc_done && !tbl_iss_done);

  // LOOKUPS
  a_lkp_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) rx_lkp_valid |-> tbl_sweep_done);

  a_lkp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rx_lkp_valid |=> !rx_lkp_valid);

  // Results change only LKP_LAT cycles after a lookup and are held otherwise.
  a_results_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rx_lkp_valid, LkpLat
  ) |-> $stable(
      tbl_ins_entry
  ) && $stable(
      tbl_acc_entry
  ) && $stable(
      tbl_iss_entry
  ) && $stable(
      tbl_ins_perr
  ) && $stable(
      tbl_acc_perr
  ) && $stable(
      tbl_iss_perr
  ));

  // COMMAND HANDSHAKES
  a_ins_done_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ins_done |-> csr_ins_req);
  a_acc_done_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_acc_done |-> csr_acc_req);
  a_iss_done_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_iss_done |-> csr_iss_req);

  a_ins_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ins_done |=> !tbl_ins_done);
  a_acc_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_acc_done |=> !tbl_acc_done);
  a_iss_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_iss_done |=> !tbl_iss_done);

  a_ins_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_ins_req && !tbl_ins_done |=> csr_ins_req && $stable(
      csr_ins_rdbk
  ) && $stable(
      csr_ins_index
  ) && $stable(
      csr_ins_wdata
  ) && $stable(
      csr_ins_inject
  ));
  a_acc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_acc_req && !tbl_acc_done |=> csr_acc_req && $stable(
      csr_acc_rdbk
  ) && $stable(
      csr_acc_index
  ) && $stable(
      csr_acc_wdata
  ) && $stable(
      csr_acc_inject
  ));
  a_iss_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_iss_req && !tbl_iss_done |=> csr_iss_req && $stable(
      csr_iss_rdbk
  ) && $stable(
      csr_iss_index
  ) && $stable(
      csr_iss_wdata
  ) && $stable(
      csr_iss_inject
  ));

  // Proved bounds from a pending request to its done once the sweep has ended.
  a_ins_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_ins_req && tbl_sweep_done |-> ##[0:InsDoneMax] tbl_ins_done);
  a_acc_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_acc_req && tbl_sweep_done |-> ##[0:4] tbl_acc_done);
  a_iss_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_iss_req && tbl_sweep_done |-> ##[0:6] tbl_iss_done);

  a_ins_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_ins_req |-> (csr_ins_index >> INSTR_AW) == 0);
  a_acc_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_acc_req |-> (csr_acc_index >> ACCT_AW) == 0);
  a_iss_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_iss_req |-> (csr_iss_index >> ISSUER_AW) == 0);

  // RAM PORTS
  // A lookup read is never displaced, and the sweep and software never meet it or each other.
  a_ins_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ins_lkp_rd, ins_x_go, ins_sweep_wr, ins_sw_go}
  ) && (!ins_lkp_rd || (ins_ram_en && !ins_ram_we)) && (!ins_x_go || (ins_ram_en && !ins_ram_we)));

  // REPORT LOOKUPS
  // A report lookup waits at most one cycle for the port and its result is held from the
  // request + XlkpLatMax until the next report lookup loads.
  a_xlkp_gate_x :
  assert property (@(posedge clk) disable iff (!rst_n) GATE_X == 0 |-> !oot_xlkp_valid && !ins_x_go);
  a_xlkp_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) oot_xlkp_valid |-> tbl_sweep_done);
  a_xlkp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) oot_xlkp_valid |=> !oot_xlkp_valid [* 3]);
  a_xlkp_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      oot_xlkp_valid |-> ##[1:XlkpLatMax-1] ins_xlkp_load);
  a_xlkp_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      ins_xlkp_load
  ) |-> $stable(
      tbl_x_ins_entry
  ) && $stable(
      tbl_x_ins_perr
  ));
  a_acc_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {acc_lkp_rd, acc_sweep_wr, acc_sw_go}
  ) && (!acc_lkp_rd || (acc_ram_en && !acc_ram_we)));
  a_iss_port :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {iss_lkp_rd, iss_sweep_wr, iss_sw_go}
  ) && (!iss_lkp_rd || (iss_ram_en && !iss_ram_we)));

  a_sweep_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ins_sweep_wr || (ins_ram_en && ins_ram_we)) &&
          (!acc_sweep_wr || (acc_ram_en && acc_ram_we)) &&
          (!iss_sweep_wr || (iss_ram_en && iss_ram_we)));

  // PARITY EVENTS
  a_perr_table :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_perr_valid |-> tbl_perr_table <= 4'd2);

  // COVERAGE
  c_lkp_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rx_lkp_valid ##2 rx_lkp_valid);
  c_commit_beside_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) ins_sw_go ##1 ins_lkp_rd);
  c_perr_event :
  cover property (@(posedge clk) disable iff (!rst_n) tbl_perr_valid);
  c_xlkp_displaced :
  cover property (@(posedge clk) disable iff (!rst_n) oot_xlkp_valid && ins_lkp_rd);

endmodule

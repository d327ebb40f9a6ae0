// Accumulator bank cover points

module sng_accum_bank_cov #(
    parameter int unsigned BANK = 0
) (
    input logic clk,
    input logic rst_n,
    input logic apply,
    input logic newer_hit,
    input logic older_hit,
    input logic rebuild_all,
    input logic rebuild_check,
    input logic basis_apply,
    input logic basis_etf,
    input logic basis_capture,
    input logic group_newer_hit,
    input logic group_older_hit,
    input logic update_apply,
    input logic rate_apply,
    input logic rate_capture,
    input logic check_apply,
    input logic check_first,
    input logic check_mismatch,
    input logic init_apply,
    input logic check_group_foreign,
    input logic check_rates_captured
);

  typedef enum int unsigned {
    MERGE_ONE,
    MERGE_TWO
  } merge_e;

  // Merges of a read with the rows still in flight, per bank
  covergroup cg_bank_merge with function sample (int unsigned bank, merge_e merge);
    cp_bank: coverpoint bank {
      bins bank0 = {0};
      bins bank1 = {1};
      bins bank2 = {2};
      bins bank3 = {3};
      bins bank4 = {4};
      bins bank5 = {5};
      bins bank6 = {6};
      bins bank7 = {7};
    }
    cp_merge: coverpoint merge {bins one_row = {MERGE_ONE}; bins two_rows = {MERGE_TWO};}
    x_bank_merge: cross cp_bank, cp_merge;
  endgroup

  cg_bank_merge u_merge = new();

  // Sample each applied access that met a row in flight
  always @(posedge clk) begin
    if (rst_n && apply && (newer_hit || older_hit)) begin
      u_merge.sample(BANK, (newer_hit && older_hit) ? MERGE_TWO : MERGE_ONE);
    end
  end

  // Rebuild of every basket, and a rebuild outside a swap
  c_rebuild_all :
  cover property (@(posedge clk) disable iff (!rst_n) rebuild_all);

  c_rebuild_check :
  cover property (@(posedge clk) disable iff (!rst_n) rebuild_check);

  // Basis updates on a member and on the ETF entry, and one taken into the capture row
  c_basis_applied :
  cover property (@(posedge clk) disable iff (!rst_n) basis_apply && !basis_etf);

  c_basis_etf_written :
  cover property (@(posedge clk) disable iff (!rst_n) basis_apply && basis_etf);

  c_basis_etf_captured :
  cover property (@(posedge clk) disable iff (!rst_n) basis_apply && basis_etf && basis_capture);

  // Updates of one group merging in flight, and of another group of the same basket
  c_group_merge_newer :
  cover property (@(posedge clk) disable iff (!rst_n) update_apply && group_newer_hit);

  c_group_merge_older :
  cover property (@(posedge clk) disable iff (!rst_n) update_apply && group_older_hit && !group_newer_hit);

  c_row_merge_other_group :
  cover property (@(posedge clk) disable iff (!rst_n)
    update_apply && (newer_hit || older_hit) && !group_newer_hit && !group_older_hit);

  // Rates written, also into the capture row, and a foreign group that a check finds wrong
  c_rate_written :
  cover property (@(posedge clk) disable iff (!rst_n) rate_apply);

  c_rate_captured :
  cover property (@(posedge clk) disable iff (!rst_n) rate_apply && rate_capture);

  c_check_group_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) check_apply && !check_first && check_mismatch);

  c_init_sequence :
  cover property (@(posedge clk) disable iff (!rst_n) init_apply);

  // Rate overwrite merging with an update of its group in flight
  c_rate_merge_newer :
  cover property (@(posedge clk) disable iff (!rst_n) rate_apply && group_newer_hit);

  c_rate_merge_older :
  cover property (@(posedge clk) disable iff (!rst_n) rate_apply && group_older_hit && !group_newer_hit);

  // Check of a foreign group whose rates the pass captured
  c_check_rates_captured :
  cover property (@(posedge clk) disable iff (!rst_n) check_apply && check_group_foreign && check_rates_captured);

endmodule

bind sng_accum_bank sng_accum_bank_cov #(
    .BANK(BANK)
) u_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .apply    (p1_valid && advance),
    .newer_hit(row_newer_hit),
    .older_hit(row_older_hit),
    .rebuild_all(ecc_ctl.rebuild_all),
    .rebuild_check(p1_valid && advance && (p1_op.op == sng_bank_pkg::OP_CHECK) && !p1_op.swap && rebuild),
    .basis_apply(p1_valid && advance && (p1_op.op == sng_bank_pkg::OP_UPDATE) && (p1_op.kind == sng_pkg::UPD_BASIS)),
    .basis_etf(p1_op.etf_write),
    .basis_capture(capture_hit),
    .group_newer_hit(group_newer_hit),
    .group_older_hit(group_older_hit),
    .update_apply(p1_valid && advance && (p1_op.op == sng_bank_pkg::OP_UPDATE)),
    .rate_apply(p1_valid && advance && (p1_op.op == sng_bank_pkg::OP_UPDATE) && p1_op.rate_write),
    .rate_capture(capture_hit),
    .check_apply(p1_valid && advance && (p1_op.op == sng_bank_pkg::OP_CHECK)),
    .check_first(p1_op.first),
    .check_mismatch(mismatch),
    .init_apply(p1_valid && advance && (p1_op.op == sng_bank_pkg::OP_INIT) && p1_op.last),
    .check_group_foreign(p1_op.group != sng_pkg::GROUP_W'(sng_pkg::DOLLAR_GROUP)),
    .check_rates_captured(u_update.held_group.rates_written)
);

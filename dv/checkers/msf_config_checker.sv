// Configuration unit checker

`include "msf_defs.vh"

module msf_config_checker #(
    parameter NUM_LAYERS = 8
) (
    input                                  clk,
    input                                  rst,
    input                                  init_busy,
    input                                  reg_wr_valid,
    input                                  reg_rd_valid,
    input                                  reg_rd_done,
    input                                  coef_rd_valid,
    input                                  coef_commit,
    input [               `MSF_BCID_W-1:0] orbit_length,
    input                                  drain,
    input                                  copy,
    input                                  rd_issue,
    input                                  post_write,
    input                                  post_valid,
    input                                  replay
);

  localparam DONE_LIMIT = 8;

  logic        read_pending;
  logic [ 3:0] read_age;

  // Track the outstanding register read
  always_ff @(posedge clk) begin
    if (rst) begin
      read_pending <= 1'b0;
      read_age <= 4'd0;
    end else if (reg_rd_valid) begin
      read_pending <= 1'b1;
      read_age <= 4'd0;
    end else if (reg_rd_done) begin
      read_pending <= 1'b0;
    end else if (read_pending) begin
      read_age <= read_age + 4'd1;
    end
  end

  // One register request at a time
  a_one_request :
  assert property (@(posedge clk) disable iff (rst) !(reg_rd_valid && reg_wr_valid));

  a_read_outstanding :
  assert property (@(posedge clk) disable iff (rst) reg_rd_valid |-> !read_pending || reg_rd_done);

  // Reads finish within eight cycles
  a_read_time :
  assert property (@(posedge clk) disable iff (rst) read_pending |-> read_age < DONE_LIMIT);

  a_done_pending :
  assert property (@(posedge clk) disable iff (rst) reg_rd_done |-> read_pending);

  // A register read never takes a fitter cycle
  a_fitter_first :
  assert property (@(posedge clk) disable iff (rst) coef_rd_valid |-> !rd_issue);

  a_no_commit_in_init :
  assert property (@(posedge clk) disable iff (rst) coef_commit |-> !init_busy);

  // Shadow writes wait while the banks are busy
  a_commit_outside_hold :
  assert property (@(posedge clk) disable iff (rst) coef_commit |-> !drain && !copy);

  a_post_free :
  assert property (@(posedge clk) disable iff (rst) post_write |-> !post_valid);

  a_replay_after_copy :
  assert property (@(posedge clk) disable iff (rst) replay |-> post_valid && !drain && !copy);

  // Orbit length stays at or above its minimum
  a_orbit_min :
  assert property (@(posedge clk) disable iff (rst) orbit_length >= `MSF_ORBIT_MIN);

endmodule

bind msf_config msf_config_checker #(
    .NUM_LAYERS(NUM_LAYERS)
) u_config_checker (
    .clk(clk),
    .rst(rst),
    .init_busy(init_busy),
    .reg_wr_valid(reg_wr_valid),
    .reg_rd_valid(reg_rd_valid),
    .reg_rd_done(reg_rd_done),
    .coef_rd_valid(coef_rd_valid),
    .coef_commit(coef_commit),
    .orbit_length(orbit_length),
    .drain(drain),
    .copy(copy),
    .rd_issue(rd_issue),
    .post_write(post_write),
    .post_valid(post_valid_reg),
    .replay(replay)
);

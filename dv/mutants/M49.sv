// Miter of planted fault M49

`include "msf_defs.vh"

module msf_m49_miter #(
    parameter NUM_LAYERS = 4
) (
    input                        clk,
    input                        rst,
    input                        init_busy,
    input                        scrub_enable,
    input                        coef_rd_valid,
    input                        coef_rd_bank,
    input  [     NUM_LAYERS-1:0] coef_rd_mask,
    input                        reg_rd_en,
    input  [       NUM_LAYERS:0] reg_rd_addr,
    input                        commit_en,
    input  [       NUM_LAYERS:0] commit_addr,
    input  [`MSF_COEF_SET_W-1:0] commit_data,
    input                        copy_begin,
    input                        copy_active,
    input                        copy_from
);

  localparam COEF_SET_W = `MSF_COEF_SET_W;
  localparam WORDS = 2 << NUM_LAYERS;

  wire [COEF_SET_W-1:0] gold_rd_data;
  wire                  gold_rd_err;
  wire                  gold_copy_end;
  wire                  gold_scrub_fixed;
  wire                  gold_scrub_double;
  wire [           2:0] gold_mismatch;
  wire [COEF_SET_W-1:0] gate_rd_data;
  wire                  gate_rd_err;
  wire                  gate_copy_end;
  wire                  gate_scrub_fixed;
  wire                  gate_scrub_double;
  wire [           2:0] gate_mismatch;

  // Original and mutated coefficient set on the same inputs
  msf_config_coef #(
      .NUM_LAYERS(NUM_LAYERS)
  ) gold (
      .clk          (clk),
      .rst          (rst),
      .init_busy    (init_busy),
      .scrub_enable (scrub_enable),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank (coef_rd_bank),
      .coef_rd_mask (coef_rd_mask),
      .coef_rd_data (gold_rd_data),
      .coef_rd_err  (gold_rd_err),
      .reg_rd_en    (reg_rd_en),
      .reg_rd_addr  (reg_rd_addr),
      .commit_en    (commit_en),
      .commit_addr  (commit_addr),
      .commit_data  (commit_data),
      .copy_begin   (copy_begin),
      .copy_active  (copy_active),
      .copy_from    (copy_from),
      .copy_end     (gold_copy_end),
      .scrub_fixed  (gold_scrub_fixed),
      .scrub_double (gold_scrub_double),
      .mismatch     (gold_mismatch)
  );

  msf_config_coef_mutant #(
      .NUM_LAYERS(NUM_LAYERS)
  ) gate (
      .clk          (clk),
      .rst          (rst),
      .init_busy    (init_busy),
      .scrub_enable (scrub_enable),
      .coef_rd_valid(coef_rd_valid),
      .coef_rd_bank (coef_rd_bank),
      .coef_rd_mask (coef_rd_mask),
      .coef_rd_data (gate_rd_data),
      .coef_rd_err  (gate_rd_err),
      .reg_rd_en    (reg_rd_en),
      .reg_rd_addr  (reg_rd_addr),
      .commit_en    (commit_en),
      .commit_addr  (commit_addr),
      .commit_data  (commit_data),
      .copy_begin   (copy_begin),
      .copy_active  (copy_active),
      .copy_from    (copy_from),
      .copy_end     (gate_copy_end),
      .scrub_fixed  (gate_scrub_fixed),
      .scrub_double (gate_scrub_double),
      .mismatch     (gate_mismatch)
  );

  // Mark the cycles after the first reset
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // Reset first
  always @* begin
    if (!started_reg) begin
      assume (rst);
    end
  end

  // Compare every output
  always @* begin
    if (started_reg) begin
      assert (gold_rd_data == gate_rd_data);
      assert (gold_rd_err == gate_rd_err);
      assert (gold_copy_end == gate_copy_end);
      assert (gold_scrub_fixed == gate_scrub_fixed);
      assert (gold_scrub_double == gate_scrub_double);
      assert (gold_mismatch == gate_mismatch);
    end
  end

  // The RAM has no reset, and it is written in the reset cycle from the state
  // before it, so both copies start alike
  always @* begin
    if (!started_reg) begin
      assume (gold.u_init.u_copy_a.value_reg == gate.u_init.u_copy_a.value_reg);
      assume (gold.u_init.u_copy_b.value_reg == gate.u_init.u_copy_b.value_reg);
      assume (gold.u_init.u_copy_c.value_reg == gate.u_init.u_copy_c.value_reg);
      assume (gold.u_copy.u_copy_a.value_reg == gate.u_copy.u_copy_a.value_reg);
      assume (gold.u_copy.u_copy_b.value_reg == gate.u_copy.u_copy_b.value_reg);
      assume (gold.u_copy.u_copy_c.value_reg == gate.u_copy.u_copy_c.value_reg);
      assume (gold.u_scrub.u_copy_a.value_reg == gate.u_scrub.u_copy_a.value_reg);
      assume (gold.u_scrub.u_copy_b.value_reg == gate.u_scrub.u_copy_b.value_reg);
      assume (gold.u_scrub.u_copy_c.value_reg == gate.u_scrub.u_copy_c.value_reg);
      assume (gold.u_coef_ram.rd_data == gate.u_coef_ram.rd_data);
      assume (gold.copy_code_reg == gate.copy_code_reg);
      assume (gold.scrub_data_reg == gate.scrub_data_reg);
      assume (gold.scrub_single_reg == gate.scrub_single_reg);
      assume (gold.scrub_double_reg == gate.scrub_double_reg);
    end
  end

  // Relate the register states for the induction. Every voted register, the
  // held words and the RAM match, except the held double-error flag, which
  // may differ only while no scrub write-back is pending.
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      always @* begin
        if (!started_reg) begin
          assume (gold.u_coef_ram.mem[word] == gate.u_coef_ram.mem[word]);
        end else begin
          assert (gold.u_coef_ram.mem[word] == gate.u_coef_ram.mem[word]);
        end
      end
    end
  endgenerate

  always @* begin
    if (started_reg) begin
      assert (gold.u_init.u_copy_a.value_reg == gate.u_init.u_copy_a.value_reg);
      assert (gold.u_init.u_copy_b.value_reg == gate.u_init.u_copy_b.value_reg);
      assert (gold.u_init.u_copy_c.value_reg == gate.u_init.u_copy_c.value_reg);
      assert (gold.u_copy.u_copy_a.value_reg == gate.u_copy.u_copy_a.value_reg);
      assert (gold.u_copy.u_copy_b.value_reg == gate.u_copy.u_copy_b.value_reg);
      assert (gold.u_copy.u_copy_c.value_reg == gate.u_copy.u_copy_c.value_reg);
      assert (gold.u_scrub.u_copy_a.value_reg == gate.u_scrub.u_copy_a.value_reg);
      assert (gold.u_scrub.u_copy_b.value_reg == gate.u_scrub.u_copy_b.value_reg);
      assert (gold.u_scrub.u_copy_c.value_reg == gate.u_scrub.u_copy_c.value_reg);
      assert (gold.u_coef_ram.rd_data == gate.u_coef_ram.rd_data);
      assert (gold.copy_code_reg == gate.copy_code_reg);
      assert (gold.scrub_data_reg == gate.scrub_data_reg);
      assert (gold.scrub_single_reg == gate.scrub_single_reg);
      assert (gold.scrub_double_reg == gate.scrub_double_reg || !gold.scrub_wb_valid);
    end
  end

endmodule

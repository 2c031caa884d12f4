module lpw_apb_props #(
    parameter int unsigned ADDR_WIDTH = 12,
    parameter int unsigned DATA_WIDTH = 32,
    parameter int unsigned STRB_WIDTH = DATA_WIDTH / 8,
    parameter type req_t = logic,
    parameter type rsp_t = logic,
    parameter int unsigned WAIT_BOUND = 16,
    parameter int unsigned RECOVERY_CYCLES = 16
) (
    input logic pclk,
    input logic clk,
    input logic presetn_async,
    input logic rst_n_async,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [ADDR_WIDTH-1:0] paddr,
    input logic [DATA_WIDTH-1:0] pwdata,
    input logic [STRB_WIDTH-1:0] pstrb,
    input logic [DATA_WIDTH-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    input logic issue,
    input logic port_idle,
    input logic core_live,
    input logic req_phase,
    input logic ack_seen,

    input logic reg_valid,
    input req_t reg_req,
    input rsp_t reg_rsp
);

  localparam int unsigned CountWidth = 6;

  // issued request, kept across every reset so that a late perform is still matched
  req_t issued = '0;
  logic issued_mark = 1'b0;
  logic answered = 1'b0;
  logic access_issued = 1'b0;

  // a perform flips the mark, and an issue copies it, so the two differ once performed
  logic perform_mark = 1'b0;
  logic [DATA_WIDTH-1:0] perform_rdata = '0;
  logic perform_error = 1'b0;
  logic performed;
  logic settled;

  // waiting and recovery
  logic any_reset_n;
  logic [CountWidth-1:0] wait_cycles;
  logic [CountWidth-1:0] pclk_since_reset;
  logic [CountWidth-1:0] clk_since_reset;
  logic recovered;
  logic access_recovered;
  logic performed_now;

  // core reset met by the access in flight
  logic core_reset_in_access;

  assign any_reset_n = presetn_async && rst_n_async;

  always_ff @(posedge pclk) begin
    if (issue) begin
      issued_mark <= perform_mark;
      issued.write <= pwrite;
      issued.addr <= paddr;
      issued.wdata <= pwdata;
      issued.strb <= pstrb;
      answered <= 1'b0;
      access_issued <= 1'b1;
    end else if (pready) begin
      answered <= answered || access_issued;
      access_issued <= 1'b0;
    end else if (!psel) begin
      access_issued <= 1'b0;
    end
  end

  // A flop behind the synchronized reset can keep a random start value until the
  // first clock edge in reset, so no check samples that edge.
`ifdef FORMAL
  initial settled = 1'b0;
  always_ff @(posedge clk) settled <= 1'b1;
`else
  initial begin
    settled = 1'b0;
    @(posedge clk);
    @(negedge clk);
    settled = 1'b1;
  end
`endif

  always_ff @(posedge clk) begin
    if (reg_valid) begin
      perform_mark  <= !perform_mark;
      perform_rdata <= reg_req.write ? '0 : reg_rsp.rdata;
      perform_error <= reg_rsp.error;
    end
  end

  always_ff @(posedge pclk or negedge presetn_async) begin
    if (!presetn_async) begin
      wait_cycles <= '0;
    end else if (psel && !pready) begin
      wait_cycles <= wait_cycles + 1'b1;
    end else begin
      wait_cycles <= '0;
    end
  end

  always_ff @(posedge pclk or negedge any_reset_n) begin
    if (!any_reset_n) begin
      pclk_since_reset <= '0;
      access_recovered <= 1'b0;
    end else begin
      if (pclk_since_reset != '1) begin
        pclk_since_reset <= pclk_since_reset + 1'b1;
      end
      if (psel && !penable) begin
        access_recovered <= recovered;
      end
    end
  end

  always_ff @(posedge clk or negedge any_reset_n) begin
    if (!any_reset_n) begin
      clk_since_reset <= '0;
    end else if (clk_since_reset != '1) begin
      clk_since_reset <= clk_since_reset + 1'b1;
    end
  end

  // Set while the core reset is low, and cleared on an edge that completes an access or finds
  // none, so that it holds any reset from the start of a setup phase to the completing edge.
  always_ff @(posedge pclk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      core_reset_in_access <= 1'b1;
    end else if (!psel || (penable && pready)) begin
      core_reset_in_access <= 1'b0;
    end
  end

  assign recovered = (pclk_since_reset >= CountWidth'(RECOVERY_CYCLES)) &&
      (clk_since_reset >= CountWidth'(RECOVERY_CYCLES));
  assign performed = perform_mark != issued_mark;
  assign performed_now = reg_valid && !performed && !answered && (reg_req == issued);

`ifdef FORMAL
  always @(posedge clk) begin
    // performed once, only for an issued request that has not been answered
    if (settled && reg_valid) assert (performed_now);
  end

  always @(posedge pclk) begin
    if (presetn_async) begin
      // a good answer is the result of this access
      if (pready && !pslverr) begin
        assert (access_issued && performed && !perform_error && prdata == perform_rdata);
      end

      // PREADY only in the access phase
      if (pready) assert (psel && penable);

      // every access completes within the bound
      assert (wait_cycles <= CountWidth'(WAIT_BOUND));

      // phases agree whenever the port may issue
      if (port_idle && core_live) assert (req_phase == ack_seen);

      // once both halves have recovered, an access is performed
      if (pready && access_recovered && rst_n_async) begin
        assert (access_issued && performed && pslverr == perform_error);
      end

      // an access met by a core reset is refused
      if (pready && core_reset_in_access) assert (pslverr);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!settled) reg_valid |-> performed_now);
  assert property (@(posedge pclk) disable iff (!presetn_async)
      pready && !pslverr |-> access_issued && performed && !perform_error &&
      prdata == perform_rdata);
  assert property (@(posedge pclk) disable iff (!presetn_async) pready |-> psel && penable);
  assert property (@(posedge pclk) disable iff (!presetn_async)
      psel && !pready |-> ##[0:WAIT_BOUND] pready);
  assert property (@(posedge pclk) disable iff (!presetn_async)
      port_idle && core_live |-> req_phase == ack_seen);
  assert property (@(posedge pclk) disable iff (!presetn_async || !rst_n_async)
      pready && access_recovered |-> access_issued && performed &&
      pslverr == perform_error);
  assert property (@(posedge pclk) disable iff (!presetn_async)
      pready && core_reset_in_access |-> pslverr);
`endif

endmodule

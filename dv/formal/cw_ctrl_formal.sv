// Formal harness for the APB side of cw_ctrl
module cw_ctrl_formal
  import cw_pkg::*;
#(
    parameter  int unsigned NUM_CHANNELS = CW_NUM_CHANNELS,
    localparam int unsigned ADDR_WIDTH   = 16,
    localparam int unsigned DATA_WIDTH   = 32,
    localparam int unsigned STRB_WIDTH   = DATA_WIDTH / 8
) (
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [ADDR_WIDTH-1:0] apb_paddr,
    input logic [DATA_WIDTH-1:0] apb_pwdata,
    input logic [STRB_WIDTH-1:0] apb_pstrb,
    input logic [           2:0] apb_pprot,

    input cw_chan_status_t [NUM_CHANNELS-1:0] chan_ctrl_status,

    input logic [NUM_CHANNELS-1:0]                         coef_ctrl_done,
    input logic [NUM_CHANNELS-1:0][CW_COEF_DATA_WIDTH-1:0] coef_ctrl_read_data
);

  localparam int unsigned WindowWidth = 4;
  localparam int unsigned CycleWidth = 3;

  logic         [        DATA_WIDTH-1:0] apb_prdata;
  logic                                  apb_pready;
  logic                                  apb_pslverr;
  logic                                  irq;
  cw_power_e    [      NUM_CHANNELS-1:0] ctrl_chan_power;
  logic         [      NUM_CHANNELS-1:0] ctrl_chan_core_reset;
  cw_chan_cfg_t [      NUM_CHANNELS-1:0] ctrl_chan_pending_cfg;
  logic         [      NUM_CHANNELS-1:0] ctrl_chan_apply_pending;
  logic         [      NUM_CHANNELS-1:0] ctrl_chan_apply_flushing;
  logic         [      NUM_CHANNELS-1:0] ctrl_chan_drop_clear;
  logic         [      NUM_CHANNELS-1:0] ctrl_coef_request;
  logic                                  ctrl_coef_write;
  logic         [CW_COEF_ADDR_WIDTH-1:0] ctrl_coef_address;
  logic         [CW_COEF_DATA_WIDTH-1:0] ctrl_coef_write_data;

  cw_ctrl #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .ctrl_chan_power         (ctrl_chan_power),
      .ctrl_chan_core_reset    (ctrl_chan_core_reset),
      .ctrl_chan_pending_cfg   (ctrl_chan_pending_cfg),
      .ctrl_chan_apply_pending (ctrl_chan_apply_pending),
      .ctrl_chan_apply_flushing(ctrl_chan_apply_flushing),
      .ctrl_chan_drop_clear    (ctrl_chan_drop_clear),
      .chan_ctrl_status        (chan_ctrl_status),
      .ctrl_coef_request       (ctrl_coef_request),
      .ctrl_coef_write         (ctrl_coef_write),
      .ctrl_coef_address       (ctrl_coef_address),
      .ctrl_coef_write_data    (ctrl_coef_write_data),
      .coef_ctrl_done          (coef_ctrl_done),
      .coef_ctrl_read_data     (coef_ctrl_read_data)
  );

  // One clock edge every two solver steps
  cw_formal_clock u_clock (.clk(clk));

  // Reset at the start, then run
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Transfer class. A coefficient access is a well-formed access to the coefficient words of an
  // existing channel, and every other access is a register access.
  logic                   access;
  logic [WindowWidth-1:0] window;
  logic                   coef_access;

  assign access = apb_psel & apb_penable;
  assign window = apb_paddr[ADDR_WIDTH-1-:WindowWidth];
  assign coef_access = window != '0 && window <= WindowWidth'(NUM_CHANNELS)
      && apb_paddr[11:10] == 2'b10 && apb_paddr[1:0] == 2'b00 && (!apb_pwrite || &apb_pstrb);

  // Previous cycle and the length of the access phase so far
  logic                  setup_prev_q;
  logic                  waiting_prev_q;
  logic                  done_prev_q;
  logic                  coef_done_prev_q;
  logic [ADDR_WIDTH-1:0] paddr_prev_q;
  logic                  pwrite_prev_q;
  logic [DATA_WIDTH-1:0] pwdata_prev_q;
  logic [STRB_WIDTH-1:0] pstrb_prev_q;
  logic [CycleWidth-1:0] access_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_prev_q     <= 1'b0;
      waiting_prev_q   <= 1'b0;
      done_prev_q      <= 1'b0;
      coef_done_prev_q <= 1'b0;
      paddr_prev_q     <= '0;
      pwrite_prev_q    <= 1'b0;
      pwdata_prev_q    <= '0;
      pstrb_prev_q     <= '0;
      access_cycles_q  <= '0;
    end else begin
      setup_prev_q     <= apb_psel & !apb_penable;
      waiting_prev_q   <= access & !apb_pready;
      done_prev_q      <= access & apb_pready;
      coef_done_prev_q <= |(ctrl_coef_request & coef_ctrl_done);
      paddr_prev_q     <= apb_paddr;
      pwrite_prev_q    <= apb_pwrite;
      pwdata_prev_q    <= apb_pwdata;
      pstrb_prev_q     <= apb_pstrb;
      if (access && !apb_pready) begin
        if (access_cycles_q != '1) begin
          access_cycles_q <= access_cycles_q + 1'b1;
        end
      end else begin
        access_cycles_q <= '0;
      end
    end
  end

  // APB requester
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      assume (!apb_penable || apb_psel);
      if (setup_prev_q || waiting_prev_q) begin
        assume (access);
        assume (apb_paddr == paddr_prev_q && apb_pwrite == pwrite_prev_q);
        assume (apb_pwdata == pwdata_prev_q && apb_pstrb == pstrb_prev_q);
      end
      if (done_prev_q) begin
        assume (!apb_penable);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // Register accesses have exactly one wait state
      if (access && !coef_access && access_cycles_q == '0) begin
        RegisterWaitState : assert (!apb_pready);
      end
      if (access && !coef_access && access_cycles_q == CycleWidth'(1)) begin
        RegisterReady : assert (apb_pready);
      end

      // A coefficient access completes in the cycle after the RAM reports done
      if (access && coef_access) begin
        CoefficientReady : assert (apb_pready == coef_done_prev_q);
      end
      if (access && coef_access && access_cycles_q != '0 && !apb_pready) begin
        CoefficientRequest :
        assert (ctrl_coef_request == NUM_CHANNELS'(1) << (window - 1'b1)
            && ctrl_coef_write == apb_pwrite && ctrl_coef_address == apb_paddr[9:2]
            && ctrl_coef_write_data == apb_pwdata);
      end
      if (!(access && coef_access)) begin
        NoRequestOutside : assert (ctrl_coef_request == '0);
      end

      // Response rules
      ErrorOnlyWithReady : assert (!apb_pslverr || apb_pready);
      ReadyOnlyInAccess : assert (!apb_pready || access);

      // Reachability of the cases above
      RegisterReadDone :
      cover (access && !coef_access && apb_pready && !apb_pwrite && !apb_pslverr);
      RegisterWriteError :
      cover (access && !coef_access && apb_pready && apb_pwrite && apb_pslverr);
      CoefficientDone :
      cover (access && coef_access && apb_pready && access_cycles_q >= CycleWidth'(3));

      // Invariants that make the proof inductive
      AccessCountMatches : assert ((access_cycles_q != '0) == waiting_prev_q);
      RequestMatchesWait : assert ((ctrl_coef_request != '0) == u_dut.coef_wait_q);
      if (u_dut.coef_wait_q) begin
        WaitOnlyInCoefficientAccess : assert (access && coef_access && access_cycles_q != '0);
      end
      if (access && !coef_access) begin
        RegisterAccessShort : assert (access_cycles_q <= CycleWidth'(1));
      end
    end
  end

endmodule

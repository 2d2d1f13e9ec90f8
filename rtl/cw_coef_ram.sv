// Coefficient RAM of one channel and its arbiter between pulse-cache loads and the APB port, on the
// block reset. The winner of each cycle is registered into the RAM access of the next cycle. A load keeps
// the RAM for up to LOAD_WORDS_MAX consecutive reads and an APB request waiting then takes the next
// cycle, so an APB access is done at most LOAD_WORDS_MAX + 2 cycles after its request rises. No reset
// reaches the RAM pins between clock edges, so an access in flight when rst_n falls completes as issued.
module cw_coef_ram
  import cw_pkg::*;
#(
    localparam int unsigned LOAD_WORDS_MAX = CW_CACHE_TAPS / 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          core_in_reset,
    input  logic                          ctrl_coef_request,
    input  logic                          ctrl_coef_write,
    input  logic [CW_COEF_ADDR_WIDTH-1:0] ctrl_coef_address,
    input  logic [CW_COEF_DATA_WIDTH-1:0] ctrl_coef_write_data,
    output logic                          coef_ctrl_done,
    output logic [CW_COEF_DATA_WIDTH-1:0] coef_ctrl_read_data,
    input  logic                          mf_coef_read_request,
    input  logic [CW_COEF_ADDR_WIDTH-1:0] mf_coef_read_address,
    output logic                          coef_mf_read_ready,
    output logic                          coef_mf_read_valid,
    output logic [CW_COEF_DATA_WIDTH-1:0] coef_mf_read_data
);

  localparam int unsigned BURST_WIDTH = $clog2(LOAD_WORDS_MAX + 1);

  logic port_clk;
  logic port_active;

  logic load_request;
  logic apb_waiting;
  logic burst_full;
  logic grant_load;
  logic grant_apb;

  logic [BURST_WIDTH-1:0] burst_count_q;
  logic access_q;
  logic access_apb_q;
  logic [CW_COEF_ADDR_WIDTH-1:0] load_address_q;
  logic load_data_q;
  logic apb_done_q;

  logic [CW_COEF_ADDR_WIDTH-1:0] ram_address;
  logic [CW_COEF_DATA_WIDTH-1:0] ram_read_data;

  // Arbitration

  assign load_request = mf_coef_read_request & !core_in_reset;
  assign apb_waiting = ctrl_coef_request & !access_apb_q & !apb_done_q;
  // A load is never longer than LOAD_WORDS_MAX reads, so the cut only bites when a load is frozen by a
  // stopped core clock. It keeps the APB bound even then.
  assign burst_full = burst_count_q == BURST_WIDTH'(LOAD_WORDS_MAX);
  assign coef_mf_read_ready = !core_in_reset & !(apb_waiting & burst_full);
  assign grant_load = load_request & coef_mf_read_ready;
  assign grant_apb = apb_waiting & !grant_load;

  // Always-on logic, clocked only while a requester is active or an access is in flight. The clock also
  // runs while rst_n is low, which clears the access flops at the next edge, from X at power-up too.
  assign port_active = ctrl_coef_request | load_request | access_q | load_data_q | apb_done_q |
      (burst_count_q != '0) | !rst_n;

  cw_clock_gate u_port_clock_gate (
      .clk_i        (clk),
      .enable_i     (port_active),
      .test_enable_i(1'b0),
      .clk_o        (port_clk)
  );

  always_ff @(posedge port_clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_count_q <= '0;
      load_data_q <= 1'b0;
      apb_done_q <= 1'b0;
    end else begin
      if (!grant_load) begin
        burst_count_q <= '0;
      end else if (!burst_full) begin
        burst_count_q <= burst_count_q + 1'b1;
      end
      load_data_q <= access_q & !access_apb_q;
      apb_done_q  <= access_apb_q;
    end
  end

  // The access flops drive the RAM enable and the address select, so their reset takes effect at an edge.
  // An asynchronous clear would arrive at the macro between edges, over its own branch of the reset tree.
  always_ff @(posedge port_clk) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      access_apb_q <= 1'b0;
    end else begin
      access_q <= grant_load | grant_apb;
      access_apb_q <= grant_apb;
    end
  end

  always_ff @(posedge port_clk) begin
    if (grant_load) begin
      load_address_q <= mf_coef_read_address;
    end
  end

  // RAM
  // The APB fields come straight from the control unit, which holds them until done and clears none of
  // them asynchronously.

  assign ram_address = access_apb_q ? ctrl_coef_address : load_address_q;

  cw_sram_1p #(
      .DEPTH(CW_COEF_DEPTH),
      .WIDTH(CW_COEF_DATA_WIDTH)
  ) u_sram (
      .clk         (clk),
      .rst_n       (rst_n),
      .chip_select (access_q),
      .write_enable(access_apb_q & ctrl_coef_write),
      .address     (ram_address),
      .write_data  (ctrl_coef_write_data),
      .read_data   (ram_read_data)
  );

  assign coef_ctrl_done = apb_done_q;
  assign coef_ctrl_read_data = ram_read_data;
  assign coef_mf_read_valid = load_data_q;
  assign coef_mf_read_data = ram_read_data;

endmodule

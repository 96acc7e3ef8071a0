// Reset synchronizer, asynchronous assert and synchronous release

module gmb_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_rst_chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_rst_chain <= '0;
    end else begin
      sync_rst_chain <= {sync_rst_chain[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_rst_chain[Stages-1];

endmodule

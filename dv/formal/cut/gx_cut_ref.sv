// Reference queue of the handshakes that a port performs, checked against a buffer's head
module gx_cut_ref #(
  parameter int unsigned Width = 4,
  parameter int unsigned Depth = 2
) (
  input logic             clk,
  input logic             rst_n,
  input logic             live,
  // handshake at the next edge that the reset does not cut
  input logic             push,
  input logic [Width-1:0] push_data,
  // buffer head and its pop at the next edge
  input logic             shown,
  input logic [Width-1:0] head,
  input logic             pop
);

  localparam int unsigned Slots = Depth + 2;
  localparam int unsigned LengthBits = $clog2(Slots + 1);

  logic [Slots-1:0][Width-1:0] slot;
  logic [LengthBits-1:0]       length;
  logic [LengthBits-1:0]       performed;
  logic [LengthBits-1:0]       kept;
  logic                        pending;
  logic                        started = 1'b0;

  // The last handshake counts once live shows that the reset had not fallen
  // by the falling edge after it.
  assign performed = length - LengthBits'(pending && !live);
  assign kept = performed - LengthBits'(pop);

  // Checks
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (started && rst_n) begin
      a_shown_performed : assert (!shown || performed != 0);
      a_shown_front : assert (!shown || head == slot[0]);
      a_performed_shown : assert (performed == 0 || shown);
      a_depth : assert (performed <= Depth);
    end
  end

  // Queue
  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      length  <= '0;
      pending <= 1'b0;
    end else begin
      if (pop) begin
        for (int unsigned index = 0; index + 1 < Slots; index++) begin
          slot[index] <= slot[index+1];
        end
      end
      if (push && kept < Slots) begin
        slot[kept] <= push_data;
      end
      length  <= kept + LengthBits'(push);
      pending <= push;
    end
  end

endmodule

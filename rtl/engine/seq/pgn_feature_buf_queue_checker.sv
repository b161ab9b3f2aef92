// Feature memory queue checker

module pgn_feature_buf_queue_checker #(
    parameter int unsigned WIDTH = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        in_valid,
    input logic                        in_ready,
    input logic [WIDTH-1:0]            in_data,
    input logic                        pop,
    input logic [      1:0]            valid,
    input logic [      1:0][WIDTH-1:0] entry
);

  logic                  push;
  logic                  take;
  logic [1:0]            held;
  logic [1:0][WIDTH-1:0] expected;

  assign push = in_valid && in_ready;
  assign take = pop && valid[0];

  // Model the queue in acceptance order. A clear drops every entry and the request
  // taken in its cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held <= '0;
    end else begin
      case ({
        push, take
      })
        2'b10: begin
          held <= {held[0], 1'b1};
          expected[held[0]] <= in_data;
        end
        2'b01: begin
          held <= {1'b0, held[1]};
          expected[0] <= expected[1];
        end
        2'b11: begin
          expected[0] <= in_data;
        end
        default: begin
        end
      endcase
    end
  end

  // Entries match the model in place and order, so none is lost, repeated or invented
  a_places_match :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) valid == held);

  a_head_matches :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) held[0] |-> (entry[0] == expected[0]));

  a_second_matches :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) held[1] |-> (entry[1] == expected[1]));

  // Nothing is taken into a full queue, and a queue with room takes a request
  a_no_overflow :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) push |-> !held[1]);

  a_ready_when_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !held[1] |-> in_ready);

  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);

endmodule

bind pgn_feature_buf_queue pgn_feature_buf_queue_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .pop(pop),
    .valid(valid),
    .entry(entry)
);

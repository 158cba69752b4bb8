// Age matrix with group writes and oldest-first select per port
//
// Row i holds a one for every entry that is older than entry i. A write sets
// the row of the new entry from the entries already valid plus the earlier
// writes of its own group, and clears its column in every other row. Select
// grants an entry on a port when no older entry requests the same port.
module nh_age_matrix #(
    parameter int unsigned Entries = 32,
    parameter int unsigned Writes  = 4,
    parameter int unsigned Ports   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Entries-1:0] valid_i,
    input logic [Writes-1:0][Entries-1:0] write_i,

    input  logic [Ports-1:0][Entries-1:0] request_i,
    output logic [Ports-1:0][Entries-1:0] grant_o
);

  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Entries-1:0] older_d;
  logic [Entries-1:0] written;
  logic [Writes-1:0][Entries-1:0] earlier;

  // Rows and columns of new entries
  always_comb begin
    written = '0;
    for (int unsigned w = 0; w < Writes; w++) begin
      earlier[w] = written;
      written |= write_i[w];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      older_d[i] = older_q[i] & ~written;
      for (int unsigned w = 0; w < Writes; w++) begin
        if (write_i[w][i]) begin
          older_d[i] = (valid_i & ~written) | earlier[w];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  // Oldest request per port
  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      for (int unsigned i = 0; i < Entries; i++) begin
        grant_o[p][i] = request_i[p][i] && !(|(request_i[p] & older_q[i]));
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar i = 0; i < Entries; i++) begin : gen_order_check
    for (genvar j = i + 1; j < Entries; j++) begin : gen_pair
      // Exactly one of two valid entries is the older
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (valid_i[i] && valid_i[j]) |-> (older_q[i][j] != older_q[j][i]));
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) !older_q[i][i]);
  end

  for (genvar p = 0; p < Ports; p++) begin : gen_grant_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o[p]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|request_i[p]) |-> (|grant_o[p]));
  end

  for (genvar w = 0; w < Writes; w++) begin : gen_write_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_i[w]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(write_i[w] & valid_i)));
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(write_i[w] & earlier[w])));
  end
`endif

endmodule

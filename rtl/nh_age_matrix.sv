// Age matrix with group writes and oldest-first select per port
//
// Entry i counts entry j as older when older[i][j] is set. Two valid entries
// are always ordered one way, so we keep one bit per pair (i above j) and
// read the other direction as its complement. A write sets the pairs of the
// new entry from the entries already valid plus the earlier writes of its
// own group. Select grants an entry on a port when no older entry requests
// the same port.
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

  localparam int unsigned Pairs = Entries * (Entries - 1) / 2;

  // Pair (i, j) with i > j sits at i * (i - 1) / 2 + j
  function automatic int unsigned pair_index(int unsigned row, int unsigned column);
    return row * (row - 1) / 2 + column;
  endfunction

  logic [Pairs-1:0] pair_q;
  logic [Pairs-1:0] pair_d;
  logic [Entries-1:0][Entries-1:0] older;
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

  // A pair whose lower entry is written ends up clear, which leaves the
  // upper entry older, as it is when valid. When it is not valid the pair
  // is never read. The earlier writes of a new entry are gathered with an OR
  // rather than a priority chain over the group: the sets only grow with the
  // write index, so the OR equals the set of its own write and is shallower
  // on the path from the port binding.
  always_comb begin
    for (int unsigned i = 1; i < Entries; i++) begin
      logic row_written;
      logic [Entries-1:0] row_earlier;
      row_written = 1'b0;
      row_earlier = '0;
      for (int unsigned w = 0; w < Writes; w++) begin
        row_written |= write_i[w][i];
        row_earlier |= {Entries{write_i[w][i]}} & earlier[w];
      end
      for (int unsigned j = 0; j < i; j++) begin
        if (row_written) begin
          pair_d[pair_index(i, j)] = (valid_i[j] && !written[j]) || row_earlier[j];
        end else begin
          pair_d[pair_index(i, j)] = pair_q[pair_index(i, j)] && !written[j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else begin
      pair_q <= pair_d;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        if (i > j) older[i][j] = pair_q[pair_index(i, j)];
        else if (i < j) older[i][j] = !pair_q[pair_index(j, i)];
        else older[i][j] = 1'b0;
      end
    end
  end

  // Oldest request per port
  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      for (int unsigned i = 0; i < Entries; i++) begin
        grant_o[p][i] = request_i[p][i] && !(|(request_i[p] & older[i]));
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar w = 0; w < Writes; w++) begin : gen_write_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_i[w]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(write_i[w] & valid_i)));
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(write_i[w] & earlier[w])));
  end

  for (genvar p = 0; p < Ports; p++) begin : gen_grant_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o[p]));
    assert property (@(posedge clk_i) disable iff (!rst_ni) (|request_i[p]) |-> (|grant_o[p]));
    // Only valid entries request, so only their pairs are ever read
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(request_i[p] & ~valid_i)));
  end

  for (genvar i = 0; i < Entries; i++) begin : gen_order_check
    for (genvar j = i + 1; j < Entries; j++) begin : gen_pair
      // Exactly one of two valid entries is the older
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (valid_i[i] && valid_i[j]) |-> (older[i][j] != older[j][i]));
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) !older[i][i]);
  end

  // Order of every valid pair against a write stamp kept per entry
  typedef longint unsigned stamp_t;
  stamp_t stamp_q[Entries];
  stamp_t next_stamp_q;
  logic order_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_stamp_q <= 0;
    end else begin
      for (int unsigned w = 0; w < Writes; w++) begin
        for (int unsigned i = 0; i < Entries; i++) begin
          if (write_i[w][i]) stamp_q[i] <= next_stamp_q + stamp_t'(w);
        end
      end
      next_stamp_q <= next_stamp_q + stamp_t'(Writes);
    end
  end

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = 0; j < Entries; j++) begin
        if (i != j && valid_i[i] && valid_i[j] && older[i][j] != (stamp_q[j] < stamp_q[i])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
`endif

endmodule

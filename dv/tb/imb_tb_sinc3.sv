// Reference sinc3 decimator
module imb_tb_sinc3 #(
    parameter int unsigned N = 12,
    parameter int unsigned R_MAX = 256
) (
    input logic         i_sample,
    input logic [N-1:0] i_bits
);

  // hold a full window plus the bits a search may skip
  localparam int unsigned DEPTH = 3 * R_MAX + 32;

  // store the bits, newest at head
  logic [N-1:0] ring[DEPTH];
  int unsigned head = 0;
  longint unsigned count = 0;

  always @(posedge i_sample) begin
    head = (head + 1) % DEPTH;
    ring[head] = i_bits;
    count++;
  end

  function automatic longint triangle(longint m);
    return (m + 1) * (m + 2) / 2;
  endfunction

  // weigh the bit k places older than the newest
  function automatic longint weight(int k, int r);
    longint n = 3 * r - 3 - k;
    if (n < 0) return 0;
    if (n < r) return triangle(n);
    if (n < 2 * r) return triangle(n) - 3 * triangle(n - r);
    return (3 * r - 2 - n) * (3 * r - 1 - n) / 2;
  endfunction

  // sum the window that ends 'skip' bits before the newest
  function automatic longint word(int ch, int r, int skip = 0);
    longint sum = 0;
    for (int k = 0; k < 3 * r - 2; k++) begin
      int idx = (head + DEPTH - skip - k) % DEPTH;
      sum += weight(k, r) * (ring[idx][ch] ? 1 : -1);
    end
    return sum;
  endfunction

endmodule

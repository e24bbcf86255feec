// ita_tb_cc_rfifo_if: signals between the RAM-FIFO test and one ita_ram_fifo.
interface ita_tb_cc_rfifo_if #(
    parameter int unsigned W  = 12,
    parameter int unsigned AW = 4
) (
    input logic clk
);
  logic           rst_n;
  logic           push;
  logic   [W-1:0] push_data;
  logic           head_vld;
  logic   [W-1:0] head;
  logic           pop;
  logic   [ AW:0] count;
  logic           init_done;
  longint         cyc;
endinterface : ita_tb_cc_rfifo_if

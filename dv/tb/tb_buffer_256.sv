module tb_buffer_256;

  tb_buffer #(.BufferKiB(256)) u_tb ();

endmodule

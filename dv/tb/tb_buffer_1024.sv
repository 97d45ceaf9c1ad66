module tb_buffer_1024;

  tb_buffer #(.BufferKiB(1024)) u_tb ();

endmodule

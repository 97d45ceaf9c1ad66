+define+SYNTHESIS
syn/fakeram_models.sv
-f dv/tb/tb_buffer.f

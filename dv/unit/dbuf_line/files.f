-f dv/unit/dbuf/files.f
dv/unit/dbuf_line/tb_dbuf_line.sv

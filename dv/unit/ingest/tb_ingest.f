+incdir+rtl/include
rtl/common/erh_fifo.v
rtl/units/erh_ingest.v
dv/checkers/erh_ingest_checker.sv
dv/unit/ingest/tb_ingest.sv

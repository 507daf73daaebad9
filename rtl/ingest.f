rtl/ingest/ebc_ingest_write.sv
rtl/ingest/ebc_ingest_read.sv
rtl/ingest/ebc_ingest.sv

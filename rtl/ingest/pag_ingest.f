rtl/ingest/pag_ingest_pkg.sv
rtl/ingest/pag_ingest_parse.sv
rtl/ingest/pag_ingest_row.sv
rtl/ingest/pag_ingest_queue.sv
rtl/ingest/pag_ingest.sv

rtl/writer/ryg_writer_cursor.sv
rtl/writer/ryg_writer_records.sv
rtl/writer/ryg_writer_window.sv
rtl/writer/ryg_writer_job.sv
rtl/writer/ryg_writer_arbiter.sv
rtl/writer/ryg_writer_axi.sv
rtl/writer/ryg_result_writer.sv

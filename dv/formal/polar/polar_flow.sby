# Request order and buffer ownership of the polar decoder without its core. The flow tasks run the
# real intake and rate recovery, the search tasks free jobs and a free rate recovery. Every bmc
# task is bounded from reset, and its depth counts the reset cycle. Depths are explained in
# README.rst.

[tasks]
flow_p4 flow bmc
intake_p3 flow intake bmc
search_p3 search bmc
search_p4 search bmc
cover_flow flow cover
cover_search search cover
reach_rate_write flow reach
reach_chan_write flow reach
reach_good_job flow reach

[options]
bmc: mode bmc
cover: mode cover
reach: mode bmc
reach: expect fail
timeout 900
flow_p4: depth 40
intake_p3: depth 20
search_p3: depth 22
search_p4: depth 26
cover_flow: depth 12
reach_rate_write: depth 40
reach_chan_write: depth 40
reach_good_job: depth 19
cover_search: depth 22

[engines]
bmc: abc bmc3
reach: abc bmc3
cover: smtbmc yices

[script]
flow: read_slang -DFORMAL -G OrderCountW=3 --top cal_polar_formal_flow cal_bits_pkg.sv cal_polar_pkg.sv cal_polar_tables_pkg.sv cal_polar_formal_pkg.sv cal_fifo.sv cal_polar_req_check.sv cal_polar_formal_ram.sv cal_polar_intake.sv cal_polar_formal_chan_buffer.sv cal_polar_rate.sv cal_polar_code_params.sv cal_polar_formal_setup.sv cal_polar_search.sv cal_polar_output.sv cal_polar_formal_order.sv cal_polar_formal_flow.sv
search: read_slang -DFORMAL -G OrderCountW=3 -G FromJobs=1 -G RealRate=0 --top cal_polar_formal_flow cal_bits_pkg.sv cal_polar_pkg.sv cal_polar_tables_pkg.sv cal_polar_formal_pkg.sv cal_polar_req_check.sv cal_polar_formal_intake.sv cal_polar_formal_rate.sv cal_polar_code_params.sv cal_polar_formal_setup.sv cal_polar_search.sv cal_polar_output.sv cal_polar_formal_order.sv cal_polar_formal_flow.sv
# The stand-ins leave their choices undriven, and the front end ties them to x. Each becomes a free
# input of every cycle here, before any pass folds the x.
flow: cutpoint w:u_intake.g_buffer*.u_ram.rdata w:u_search.u_setup.finish w:u_rate.g_buffer*.u_buffer.llr_*
search: cutpoint w:u_intake.offer w:u_intake.offer_req w:u_intake.offer_status w:u_intake.offer_buffer w:u_rate.take w:u_rate.finish w:u_search.u_setup.finish
# For the order of jobs the search takes them and gives job buffers back whenever it likes
intake: cutpoint w:u_search.job_ready w:u_search.release_valid w:u_search.release_buffer
prep -top cal_polar_formal_flow

# Each task keeps its own group of assertions
flow_p4: select -set keep n:p4_*
intake_p3: select -set keep n:p3_job_*
search_p3: select -set keep n:p3_response_*
search_p4: select -set keep n:p4_table_set n:p4_chan_request
reach_rate_write: select -set keep n:r_rate_while_write
reach_chan_write: select -set keep n:r_chan_write
reach_good_job: select -set keep n:r_good_job
~cover: select -assert-min 1 @keep
~cover: chformal -assert -remove t:$check @keep %d
cover: chformal -assert -remove
# Events past the cover depth of a configuration, or outside it, are left out, see README.rst
cover_flow: chformal -cover -remove n:c_decoded_response n:c_setup_while_held n:c_chan_write_while_held n:c_rate_while_held n:c_rate_while_write n:c_chan_write
cover_search: chformal -cover -remove n:c_rate_while_write n:c_chan_write_while_held n:c_chan_write n:c_llr_error_response

[files]
../../../rtl/polar/cal_polar_typedef.svh
../../../rtl/lib/cal_bits_pkg.sv
../../../rtl/polar/cal_polar_pkg.sv
../../../rtl/polar/cal_polar_tables_pkg.sv
../../../rtl/lib/cal_fifo.sv
../../../rtl/polar/intake/cal_polar_req_check.sv
../../../rtl/polar/intake/cal_polar_intake.sv
../../../rtl/polar/search/cal_polar_rate.sv
../../../rtl/polar/search/cal_polar_code_params.sv
../../../rtl/polar/search/cal_polar_search.sv
../../../rtl/polar/output/cal_polar_output.sv
cal_polar_formal_pkg.sv
cal_polar_formal_ram.sv
cal_polar_formal_chan_buffer.sv
cal_polar_formal_setup.sv
cal_polar_formal_intake.sv
cal_polar_formal_rate.sv
cal_polar_formal_order.sv
cal_polar_formal_flow.sv

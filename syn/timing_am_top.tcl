# EGRESS READ LOOP
puts "== pace to egress buffer"
report_checks -path_delay max -through [get_pins u_pace/pace_tbuf_rd_*] -fields {fanout} -digits 1
puts "== egress buffer to pace"
report_checks -path_delay max -through [get_pins u_tbuf_egr/tbuf_dst_rd_*] -fields {fanout} -digits 1
puts "== egress buffer, ten worst endpoints"
report_checks -path_delay max -path_group u_tbuf_egr -group_path_count 10 -endpoint_path_count 1 \
  -format summary -digits 1

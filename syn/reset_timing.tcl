# Reset timing after placement

# Take back the cut on the reset, whose buffer tree placement has built
unset_path_exceptions -from [get_ports i_rst_n]
puts "reset: paths from i_rst_n are timed from here on"

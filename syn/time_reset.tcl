# reset paths are timed from placement on, once the resizer has buffered the reset net
unset_path_exceptions -from [get_ports i_rst_n]

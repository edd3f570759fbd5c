# Time the reset register's fan-out from the clock tree step on, once placement has buffered
# it. The SDC written by this step no longer holds the exception, so routing and sign-off time
# the reset too.
unset_path_exceptions -from [get_cells rst_n_reg*]

# Column scoreboard: no column is read while its write is pending
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top crn_col_scoreboard_formal crn_pkg.sv crn_col_scoreboard.sv crn_col_scoreboard_formal.sv
prep -top crn_col_scoreboard_formal

[files]
../../../rtl/crn_pkg.sv
../../../rtl/core/crn_col_scoreboard.sv
crn_col_scoreboard_formal.sv

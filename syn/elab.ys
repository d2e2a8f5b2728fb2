hierarchy -check -top mbst_top
proc
flatten

# latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# combinational loops and multiply driven nets
check -assert

hierarchy -check -top zm_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr

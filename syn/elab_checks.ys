# Elaboration checks shared by the full-size and reduced builds
hierarchy -check -auto-top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops through the submodules, which are in the design as their input-to-output paths
flatten
check -assert

# Paths from the inputs to the outputs of the checked design, with its registers cut. An input
# that reaches no output is kept as a port, so that the design still fits its instances.
delete t:$*ff*
select -set paths o:* %ci* i:* %u
delete @paths %n
setundef -undriven -anyseq

# Cagayan-FEC

Cagayan-FEC is a 100G OTU4 line-side framer with a hard-decision super-FEC. The code is a true product code of t=3 binary BCH rows and columns over GF(2^10), decoded in the syndrome domain with seven row and column iterations, and the block keeps G.709 RS(255,239) as a second mode. Every received word leaves the decoder a fixed number of cycles after it arrived, whatever the errors. The RTL is Verilog-2005, the testbench SystemVerilog with a C reference model over DPI.

The specification is in `doc/spec.rst`, the ports and unit streams in `doc/interface.rst`, the reference model in `doc/model.rst`, the review table in `doc/design_review.rst` and the test plan in `doc/test_plan.rst`.

## Status

The specification and the C reference model exist. The RTL units are added as their tests pass.

## Measured results

| Figure | Value | Make target |
|---|---|---|
| Highest BER with no residual error in 2,000 seeded blocks, reverting on, 7 iterations | 3.76e-3 | `make threshold` |
| Same, reverting off, 7 iterations | 3.76e-3 | `make threshold` |
| Same, reverting off, 10 iterations | 3.83e-3 | `make threshold` |

## Running

The test command is `make ci` (lint, test and elab). `.ci/run` installs the Python packages the checks import (numpy, galois, reedsolo) into `build/venv` and runs it.

## Known issues

- Dynamic reverting, with the rules in `doc/model.rst`, gives no threshold gain over plain decoding at 7 iterations in the model (`make threshold`).

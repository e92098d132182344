"""PRE of the three-track tentative detector case."""

import sys

import tdet_case

if __name__ == "__main__":
    sys.argv += ["--tracks", "3"]
    tdet_case.main()

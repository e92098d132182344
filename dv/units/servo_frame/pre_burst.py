"""PRE of the servo frame case 'burst'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "burst"]
    frame_case.main()

"""PRE of the servo frame case 'missing'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "missing"]
    frame_case.main()

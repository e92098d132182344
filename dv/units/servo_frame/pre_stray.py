"""PRE of the servo frame case 'stray'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "stray"]
    frame_case.main()

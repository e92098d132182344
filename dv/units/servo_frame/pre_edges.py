"""PRE of the servo frame case 'edges'."""

import sys

import frame_case

if __name__ == "__main__":
    sys.argv += ["--scenario", "edges"]
    frame_case.main()

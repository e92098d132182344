"""Reference model of the Rifted-RDC read channel."""

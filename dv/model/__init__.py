"""Reference model of the Gossan-SGM engine."""

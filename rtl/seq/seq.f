// seq unit sources

// front unit sources
